import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "omp_common"))
import ompcase  # noqa: E402

# The other rows of the budget table: eight channels at the largest S of the
# mode, eta = 0 so that every channel runs to S atoms. Each comb starts at a
# negative k0, crosses DC and leaves nulls at both band edges, so P is one
# short of N / Dp, which needs the same number of lane words.
MODES = {
    "1": dict(n_log2=7, dp_log2=1, o_log2=1, k0=-62, P=63, lg=60, s_max=16),
    "2": dict(n_log2=10, dp_log2=1, o_log2=1, k0=-510, P=511, lg=480, s_max=32),
    "3": dict(n_log2=12, dp_log2=1, o_log2=1, k0=-2046, P=2047, lg=1000, s_max=32),
    "4": dict(n_log2=13, dp_log2=2, o_log2=2, k0=-4092, P=2047, lg=1000, s_max=32),
}

seed = sys.argv[2]
cfg = dict(MODES[seed], eta=0, chan_mask=0xFF, blocks=1, cir_enable=1)
ompcase.write_case(sys.argv[1], seed, cfg)
