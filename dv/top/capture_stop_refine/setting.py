import toptest

PACKETS = 1
SCALE = 0.005
SNR_DB = 15.0
PATHS = 4
LEAD_FB = 240          # the preamble span reads W_r + rs_taps / 2 samples ahead of the preamble
GAP_FB = 100
TAIL_FB = 400
WINDOW_ABOVE_GUARD = (64, 96)   # W_r - OSR Lg, drawn from this range
STOP_SAMPLES = (36, 40)         # from the close seen in STATUS to the CTRL write
WAIT_CYCLES = 400_000           # after the stimulus, well past the bound
BOUND_CYCLES = 150_000          # from the CTRL write to the completion


def test_mode(refine_win):
    """N 128 at B 96 kHz with one block and the shortest references, with the pass at W_r, or
    without the pass for a W_r of 0."""
    mode = toptest.short_mode()
    if refine_win:
        mode.refine_enable = True
        mode.refine_win = refine_win
    assert not mode.rule_violations(), mode.rule_violations()
    return mode


def with_pass(seed):
    """Odd seeds run the pass, even seeds the same stop without it."""
    return seed % 2 == 1
