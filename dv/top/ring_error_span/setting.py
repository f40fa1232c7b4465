import numpy as np

import toptest

PACKETS = 1
SCALE = 0.005
SNR_DB = 15.0
PATHS = 4
# The preamble span reads W_r + rs_taps / 2 samples ahead of the preamble. At this lead the
# burst boundaries of seed 1 put the failed burst's B response about 1,700 cycles after the job's
# first ring read.
LEAD_FB = 236
GAP_FB = 100
TAIL_FB = 400          # covers the postamble span and the bursts after it
WINDOWS = (103, 125)   # W_r drawn from this range
BURST_FRAMES = 8


def test_mode(refine_win):
    """N 128 at B 96 kHz with one block and the shortest references, with the pass at W_r."""
    mode = toptest.short_mode()
    mode.refine_enable = True
    mode.refine_win = refine_win
    assert not mode.rule_violations(), mode.rule_violations()
    return mode


def error_frame(mode, t_post):
    """First frame of the failed burst, from the model's t_post on the Python plant. The packet
    closes about 16 samples after the postamble's hold window and the job starts at once, so
    the burst that holds the frame eight samples later is written after the start."""
    written = t_post + mode.post_len + mode.det_hold + 24
    return BURST_FRAMES * int(np.floor(written / BURST_FRAMES))
