import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "omp_common"))
import ompcase  # noqa: E402

# Block 1 is aborted while the pilot array of its first channel is read, under slow and uneven
# read latency: on odd seeds with bursts still to ask for, on even seeds with every burst asked
# for and beats still due. The blocks after it must come out as if nothing had happened.
cfg = dict(n_log2=8, dp_log2=0, o_log2=0, k0=-125, P=250, lg=60, s_max=6, eta=256, chan_mask=0x66,
           blocks=3, cir_enable=1)
ompcase.write_case(sys.argv[1], sys.argv[2], cfg)
