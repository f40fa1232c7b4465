import numpy as np

import mode as modes
import receiver
from topcapture import DEVICE_OFFSET, SNR_DB  # noqa: F401

PACKETS = 1
SCALE = 0.005
PATHS = 4
LEAD_FB = 440
GAP_FB = 100
TAIL_FB = 400
STOP_BIT = 30
SETTLE_CYCLES = 3_000           # from the stop to the second COMMIT_PTR read
# Seed 4 trips the combiner's time-0 layout assertion from its random initial state.
CASE_OF_SEED = {1: "written", 2: "late_frame", 3: "needed", 5: "quick_resume",
                6: "held_past_reads"}
# The claim end of the formula PLACED_ON is placed half a frame past a frame index of RESIDUE
# modulo 8 (setting.claim_end_position).
PLACED_ON = {"written": "exact", "late_frame": "exact", "needed": "exact",
             "quick_resume": "padded", "held_past_reads": "padded"}
RESIDUE = {"written": 0, "late_frame": 0, "needed": 1, "quick_resume": 0, "held_past_reads": 0}
# Baseband frame of the CTRL write from the placed claim end. The write lands in the last of its
# ADC frames, or in the first for the cases of STOP_IN_FIRST.
STOP_BB = {"written": 3, "late_frame": 0, "needed": 2, "quick_resume": 0, "held_past_reads": -5}
STOP_IN_FIRST = {"quick_resume"}
RESUME_CYCLES = {"quick_resume": 10}  # from the stop's completion to the resume's
OUTCOME = {"written": "ok", "late_frame": "ok", "needed": "capture_gap", "quick_resume": "ok",
           "held_past_reads": "ok"}
RING_WINDOW = 16                # ring frames compared on each side of the resume's claim end
RING_ERROR = 1e-4               # of the signal power, per ring frame against the model
STOP_BOUND_CYCLES = 2_000       # from the stop to a CAPTURE_GAP completion


def stop_frame(mode, claim_end, case):
    """Stimulus frame of the CTRL write. Baseband frame m of the device comes from stimulus frames
    2 R (m - 1) to 2 R m - 1, see DEVICE_OFFSET."""
    index = claim_end + STOP_BB[case]
    if case in STOP_IN_FIRST:
        return 2 * mode.cic_ratio * (index - 1)
    return 2 * mode.cic_ratio * index - 1


def stop_index(mode, frame):
    """Index of the stop when stimulus frame frame is the first one discarded: the baseband frame
    that it belongs to."""
    return frame // (2 * mode.cic_ratio) + 1


def job_record(mode, t_pre_raw, t_post_raw):
    """Sweep-corrected t_pre and t_post, ratio and rs_start of the coarse job record, from the
    detector's peak times in model frames."""
    ratio = (t_post_raw - t_pre_raw) / mode.l_nom
    t_pre = receiver.corrected_time(mode, t_pre_raw, ratio - 1)
    t_post = receiver.corrected_time(mode, t_post_raw, ratio - 1)
    rs_start = t_pre + (mode.d0 - mode.osr * mode.lpc) * ratio
    return t_pre, t_post, ratio, rs_start


def claim_end_position(mode, t_pre_raw, t_post_raw, formula):
    """claim_end of the coarse job record with the pass, before the floor, for the postamble span
    and for the block reads. The exact formula adds floor(rs_taps / 2) + 1 to the last output's
    position and ends the span at output L_post + W - 1, with W the window limited to
    RefineWinMax. The padded formula adds ceil(rs_taps / 2) + 5 and ends the span at
    L_post + W_r + 4."""
    _, t_post, ratio, rs_start = job_record(mode, t_pre_raw, t_post_raw)
    if formula == "exact":
        margin = mode.rs_taps // 2
        outputs = mode.post_len + min(mode.refine_win, modes.REFINE_WIN_MAX) - 1
    else:
        margin = (mode.rs_taps + 1) // 2 + 4
        outputs = mode.post_len + mode.refine_win + 4
    span = t_post + outputs * ratio + margin + 1
    blocks = rs_start + (mode.nblk * (mode.n + mode.lg) - 1) * mode.osr * ratio + margin + 1
    return span, blocks


def read_end(mode, t_pre_raw, t_post_raw):
    """One past the last frame the job reads, from every output position of both spans and the
    block and the resampler's taps around each (receiver.resample)."""
    t_pre, t_post, ratio, rs_start = job_record(mode, t_pre_raw, t_post_raw)
    window = min(mode.refine_win, modes.REFINE_WIN_MAX)
    pre = t_pre + (np.arange(mode.pre_len + 2 * window) - window) * ratio
    post = t_post + (np.arange(mode.post_len + 2 * window) - window) * ratio
    block = rs_start + np.arange(mode.nblk * (mode.n + mode.lg)) * mode.osr * ratio
    taps = np.arange(-mode.rs_taps // 2 + 1, mode.rs_taps // 2 + 1)
    last = max(int(np.floor(positions).max()) for positions in (pre, post, block))
    return last + int(taps[-1]) + 1


def claim_ends(mode, t_pre_raw, t_post_raw):
    """Claim end positions before the floor of both formulas in device frames, and the end of the
    job's reads from its output positions, also in device frames."""
    positions = {formula: max(claim_end_position(mode, t_pre_raw, t_post_raw, formula))
                 + DEVICE_OFFSET for formula in ("exact", "padded")}
    return positions, read_end(mode, t_pre_raw, t_post_raw) + DEVICE_OFFSET


def capture_end(index):
    """First frame of the burst the ring writer holds after a stop at index."""
    return index // 8 * 8


def outcome(claim_end, end):
    """Job status from the exact claim end and the capture end, None for no stop."""
    return "ok" if end is None or claim_end <= end else "capture_gap"
