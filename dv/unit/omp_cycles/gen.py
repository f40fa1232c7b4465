import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "omp_common"))
import ompcase  # noqa: E402

# Worst legal mode of the budget table: N 256, Dp 2, P 128, O 2, S 32 on eight
# channels. eta = 0 keeps every channel at 32 atoms.
cfg = dict(n_log2=8, dp_log2=1, o_log2=1, k0=-127, P=128, lg=120, s_max=32, eta=0, chan_mask=0xFF,
           blocks=1, cir_enable=1)
ompcase.write_case(sys.argv[1], sys.argv[2], cfg)
