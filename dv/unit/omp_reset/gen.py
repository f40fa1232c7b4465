import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "omp_common"))
import ompcase  # noqa: E402

# A core reset cuts block 1 at a random point, then blocks 2 and 3 must come
# out right, the first command going out in the first cycle after the reset.
cfg = dict(n_log2=8, dp_log2=2, o_log2=2, k0=-112, P=57, lg=60, s_max=8, eta=384, chan_mask=0x18,
           blocks=4, cir_enable=1)
ompcase.write_case(sys.argv[1], sys.argv[2], cfg)
