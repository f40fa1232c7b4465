import mode as modes

SCALE = 0.005
SNR_DB = 20.0
PATHS = 8
LEAD_FB = 1200         # the preamble span reads W_r + rs_taps / 2 samples ahead of the preamble
GAP_FB = 96
TAIL_FB = 1300         # covers the postamble span of W_r and the claim margin
REF_LEN = 512
REFINE_WIN = 1024      # RefineWinMax
BCLK_RATIO = 2         # core cycles per bit clock in the simulation, see plusargs
# The fast bit clock fills the ring about seven times faster against the pass than the real one.
# Seed 1 takes a ring that the writer does not wrap during the pass, seed 2 the usual 2^14 frames,
# which it wraps, so the writer must then stop at the job's claim.
RING_LOG2_OF_SEED = {1: 17, 2: 14}
# Seed 1 plays the frames from shortly before the postamble at the real bit clock and measures
# the latency target. Seed 2 stays at the fast clock, which makes the writer wrap onto the claim.
REAL_CLOCK_SEEDS = {1}


def test_mode():
    """The worst row of the block budget (N 256, Dp 2, P 128, O 2, S_max 32 with every channel at
    32 atoms, B 96 kHz, 8 hydrophones) with hyperbolic references and the widest window."""
    mode = modes.Mode(fc_hz=60e3, cic_ratio=1, osr=2, n=256, lg=48, lpc=8, nblk=2, edge_nulls=0,
                      pilot_dp=2, omp_o=2, modulation="qpsk", pre_len=REF_LEN, post_len=REF_LEN,
                      refine_enable=True, refine_win=REFINE_WIN)
    mode.s_max = min(32, mode.pilot_count // 4)
    mode.omp_eta = 1 / 256
    modes.build_tables(mode)
    modes.use_hfm(mode)
    mode.gap = max(mode.gap, int(0.01 * mode.sweep_delay + mode.det_hold / 4) + 1)
    assert not mode.rule_violations(), mode.rule_violations()
    return mode
