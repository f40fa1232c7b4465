import mode as modes

PACKETS = 2
SCALE = 0.005
SNR_DB = 15.0
PATHS = 4
LEAD_FB = 240          # the preamble span reads W_r + rs_taps / 2 samples ahead of the preamble
GAP_FB = 240           # leaves the claims free between the aborted job and the next preamble
TAIL_FB = 400
ABORT_SHARE = 0.3      # of the pass, counted from the job's start


def test_mode():
    """The e2e mode with one block, hyperbolic references and the pass at the smallest window
    that the REFINE rule allows."""
    mode = modes.Mode(fc_hz=60.5e3, cic_ratio=2, osr=2, n=256, lg=32, lpc=8, nblk=1, pilot_dp=4,
                      omp_o=2, modulation="qpsk", pre_len=128, post_len=128, refine_enable=True)
    mode.refine_win = mode.osr * mode.lg + modes.REFINE_COARSE_ERROR
    mode.s_max = mode.pilot_count // 4
    modes.build_tables(mode)
    modes.use_hfm(mode)
    assert mode.gap > 0.01 * mode.sweep_delay + mode.det_hold / 4
    assert not mode.rule_violations(), mode.rule_violations()
    return mode


def pass_cycles(mode, chunk=128):
    """Profile chunks of both spans at one point per 2 T cycles, the rough cost of the pass."""
    lags = 2 * mode.refine_win + 1
    full, last = divmod(lags, chunk)
    points = full * (mode.pre_len + chunk - 1) + (mode.pre_len + last - 1 if last else 0)
    return 2 * points * max(chunk, 2 * mode.rs_taps)
