import numpy as np

import mode as modes
import receiver
import refine
from topcapture import SNR_DB  # noqa: F401

PACKETS = 2
SCALE = 0.0
PATHS = 1
LEAD_FB = 300
GAP_FB = 1300
TAIL_FB = 300
STOP_BIT = 30
CASE_OF_SEED = {1: "closing", 2: "after_reads", 3: "no_discard"}
# Baseband frames from the frame that decides packet 1's postamble to the frame whose ADC frame
# carries the stop, in the closing and no-discard cases.
AFTER_DECISION = 4
# The after-reads case stops in the ADC frame of the capture end plus this many frames, and the
# capture end lies at least CLAIM_SLACK frames above claim_end.
AFTER_CAPTURE_END = 3
CLAIM_SLACK = 1
# Cycles from the STATUS read that shows BOUNDARY to the resume, and in the no-discard case from
# the stop to the resume. The after-reads case keeps the off time of the closing case.
RESUME_CYCLES = {"closing": 40, "after_reads": 4_200, "no_discard": 10}
POLL = {"closing": 1, "after_reads": 1, "no_discard": 0}
# The resume must land while packet 1's record is computed, this many cycles after its
# postamble event.
RESUME_WINDOW = (22, 120)


def stimulus_frame(mode, device_frame):
    """Stimulus frame whose take gives that baseband frame of the device."""
    return 2 * mode.cic_ratio * device_frame - 1


def decision_frame(mode, bb, detection):
    """Model frame whose arrival makes the postamble peak final: the hold window after the first
    crossing has ended and the correlation four positions past the peak is complete."""
    mask = [c for c in range(bb.shape[1]) if (mode.det_mask >> c) & 1]
    post = mode.tables["post"]
    c, energy = receiver.correlate(bb[:, mask].sum(axis=1), post)
    metric = np.abs(c) ** 2 / np.maximum(energy * np.sum(np.abs(post) ** 2), 1e-300)
    low = int(np.ceil(detection.t_pre + 0.99 * mode.l_nom - mode.post_margin))
    high = int(np.floor(detection.t_pre + 1.01 * mode.l_nom + mode.post_margin))
    crossing = low + int(np.flatnonzero(metric[low:high + 1] >= mode.det_theta)[0])
    peak = crossing + int(np.argmax(metric[crossing:crossing + mode.det_hold + 1]))
    return max(crossing + mode.det_hold, peak + refine.SNAPSHOT) + mode.post_len - 1


def claim_end_positions(mode, t_pre_raw, t_post_raw):
    """The job record's claim_end terms with the pass, before the floor, from the detector's
    peak times in model frames: the block reads and the postamble span. Both ends are one past
    the last frame read, floor(T / 2) + 1 past the last output's position."""
    m = int(round((t_post_raw - t_pre_raw) * 256))
    ratio = (m * 2 ** 24 + mode.l_nom // 2) // mode.l_nom / 2 ** 32
    sweep = mode.sweep_delay * (ratio - 1)
    t_pre = np.floor((t_pre_raw - sweep) * 256 + 0.5) / 256
    t_post = np.floor((t_post_raw - sweep) * 256 + 0.5) / 256
    window = min(mode.refine_win, modes.REFINE_WIN_MAX)
    reach = mode.rs_taps // 2 + 1
    rs_start = t_pre + (mode.d0 - mode.osr * mode.lpc) * ratio
    blocks = rs_start + (mode.nblk * (mode.n + mode.lg) - 1) * mode.osr * ratio + reach
    span = t_post + (mode.post_len + window - 1) * ratio + reach
    return blocks, span
