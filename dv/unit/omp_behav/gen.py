import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "omp_common"))
import ompcase  # noqa: E402

# One mode a seed: N, Dp and O across their ranges. Every comb starts at a
# negative k0, crosses DC and leaves nulls at both band edges. Seed 8 has
# O N = 2^14, so k0 must be sign-extended past its own 13 bits.
MODES = {
    "1": dict(n_log2=8, dp_log2=2, o_log2=1, k0=-116, P=58, lg=40, s_max=8, eta=512),
    "2": dict(n_log2=10, dp_log2=2, o_log2=2, k0=-450, P=224, lg=200, s_max=10, eta=384),
    "3": dict(n_log2=8, dp_log2=1, o_log2=0, k0=-117, P=118, lg=60, s_max=12, eta=256),
    "4": dict(n_log2=10, dp_log2=1, o_log2=1, k0=-409, P=411, lg=300, s_max=8, eta=512),
    "5": dict(n_log2=8, dp_log2=2, o_log2=2, k0=-108, P=56, lg=50, s_max=8, eta=640),
    "6": dict(n_log2=10, dp_log2=2, o_log2=0, k0=-436, P=220, lg=255, s_max=12, eta=256),
    "7": dict(n_log2=8, dp_log2=1, o_log2=1, k0=-120, P=120, lg=70, s_max=16, eta=720),
    "8": dict(n_log2=12, dp_log2=2, o_log2=2, k0=-1990, P=996, lg=240, s_max=8, eta=512),
}

# Seed 7 is at 3 dB SNR with eta near 2.8, so many channels stop after few
# atoms or none at all.
SNR_DB = {"7": 3.0}

seed = sys.argv[2]
cfg = dict(MODES[seed], chan_mask=0xA5, blocks=3, cir_enable=1)
ompcase.write_case(sys.argv[1], seed, cfg, snr_db=SNR_DB.get(seed, 25.0))
