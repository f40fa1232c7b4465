import numpy as np

import mode as modes
import receiver
from topcapture import BIT_PERIOD_PS, BURST_FRAMES, CORE_PERIOD_PS, DEVICE_OFFSET, FRAME_BITS

SCALE = 0.0
LEAD_FB = 440
GAP_FB = 100
TAIL_FB = 400
RESET_HELD = 4                  # whole ADC frames held in TDM reset after the one it cuts
# The gap crosses the running job's postamble span (crossing), comes after the whole claim
# (after), or crosses the span of a second job queued behind the first (queued).
CASE_OF_SEED = {1: "crossing", 2: "after", 3: "queued"}
# The gap is placed on this frame of a burst, so that the first frame lost and the frames next
# to it fall in one ring burst.
GAP_IN_BURST = 4
# From the detector's decision on the postamble peak to the record in the queue: the profile
# alignment that the event waits for and the close with the pass.
ALIGN_CYCLES = 4_180
CLOSE_CYCLES = 176
# Least distance of the gap from the close and from the postamble span's last frame.
CROSSING_MARGIN = 8
# Least distance of the gap past claim_end in the control case. The frames in the clock-crossing
# FIFO count as after the gap, and the last burst of the claim must be committed.
AFTER_MARGIN = 16
# From the arrival of a ring burst's last ADC frame to its AW, an upper bound. It only widens
# the window in which the gap is placed in cycles.
AW_LATENCY = 400
STOP_BOUND_CYCLES = 3_000       # from the gap to a CAPTURE_GAP completion


def packets_of(case):
    """Packets sent. The gap is placed against the last."""
    return 2 if case == "queued" else 1


def claim_end(mode, t_pre_job, t_post_job, ratio):
    """One past the last frame the job reads, from the job record's corrected times and ratio:
    the later of the block reads' end and the postamble span's end (specification, Doppler
    estimate)."""
    half = mode.rs_taps // 2
    window = min(mode.refine_win, modes.REFINE_WIN_MAX)
    rs_start = t_pre_job + (mode.d0 - mode.osr * mode.lpc) * ratio
    blocks = int(np.floor(rs_start + (mode.nblk * (mode.n + mode.lg) - 1) * mode.osr * ratio))
    span = int(np.floor(t_post_job + (mode.post_len + window - 1) * ratio))
    return max(blocks, span) + half + 1


def record_times(mode, t_pre_raw, t_post_raw):
    """The job record's coarse t_pre, t_post and ratio from the detector's peaks."""
    coarse = receiver.doppler_scale(mode, t_pre_raw, t_post_raw)
    return (receiver.corrected_time(mode, t_pre_raw, coarse),
            receiver.corrected_time(mode, t_post_raw, coarse), 1 + coarse)


def plan(mode, t_pre_raw, t_post_raw, case):
    """Device frames of the close, claim_end and the gap G for the detector's peaks in model
    frames. The close is the frame that lets the detector decide the postamble when the first
    crossing is at the peak, plus the frames that arrive during the alignment and the close and
    one for the detector's own latency."""
    t_pre, t_post, ratio = record_times(mode, t_pre_raw, t_post_raw)
    end = claim_end(mode, t_pre, t_post, ratio) + DEVICE_OFFSET
    frame_cycles = 2 * mode.cic_ratio * FRAME_BITS * BIT_PERIOD_PS / CORE_PERIOD_PS
    waited = int(np.ceil((ALIGN_CYCLES + CLOSE_CYCLES) / frame_cycles)) + 1
    closed = int(np.floor(t_post_raw)) + mode.det_hold + mode.post_len + waited + DEVICE_OFFSET
    if case != "after":
        low, high = closed + CROSSING_MARGIN, end - 1 - CROSSING_MARGIN
        middle = (low + high) // 2
        gap = middle - middle % BURST_FRAMES + GAP_IN_BURST
    else:
        low, high = end + AFTER_MARGIN, None
        gap = low + (GAP_IN_BURST - low) % BURST_FRAMES
    return {"closed": closed, "claim_end": end, "gap": gap, "low": low, "high": high}


def placement_problems(places):
    problems = []
    if places["gap"] < places["low"]:
        problems.append(f"gap at frame {places['gap']}, below {places['low']}")
    if places["high"] is not None and places["gap"] > places["high"]:
        problems.append(f"gap at frame {places['gap']}, above {places['high']}")
    return problems


def reset_frame(mode, gap):
    """Value of the tdm_reset scene key. The reset cuts stimulus frame 2 R G - 1, which would
    give the device's baseband frame G."""
    return 2 * mode.cic_ratio * gap
