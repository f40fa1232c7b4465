import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "omp_common"))
import ompcase  # noqa: E402

# A dictionary of 33 atoms at half-sample spacing (N 256, Dp 2, O 2, Lg 16) with S 32 and the
# lowest stop factor, so every channel runs into atoms that the chosen ones nearly span.
cfg = dict(n_log2=8, dp_log2=1, o_log2=1, k0=-127, P=128, lg=16, s_max=32, eta=1, chan_mask=0x3C,
           blocks=2, cir_enable=1)
ompcase.write_case(sys.argv[1], sys.argv[2], cfg, snr_db=[25.0, 15.0, 35.0][int(sys.argv[2]) % 3])
