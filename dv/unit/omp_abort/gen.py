import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "omp_common"))
import ompcase  # noqa: E402

# Block 1 is aborted at a random point and block 2 reads SLVERR, the others
# must come out as if nothing had happened.
cfg = dict(n_log2=8, dp_log2=1, o_log2=1, k0=-110, P=110, lg=100, s_max=10, eta=256, chan_mask=0x66,
           blocks=4, cir_enable=1)
ompcase.write_case(sys.argv[1], sys.argv[2], cfg)
