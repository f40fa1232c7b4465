import numpy as np

import mode as modes
import receiver

PACKETS = 1
SCALE = 0.005
SNR_DB = 15.0
PATHS = 4
LEAD_FB = 440
GAP_FB = 100
TAIL_FB = 400
WINDOW = (96, 127)              # W_r, drawn from this range
BIT_PERIOD_PS = 3150            # against the core clock's 3,000
STOP_BIT = 30
SETTLE_CYCLES = 3_000           # from the stop to the second COMMIT_PTR read
WAIT_CYCLES = 400_000
# Placement runs on a capture at this SNR, so the noise of the bench moves the claim end's
# position by a few hundredths of a sample at most.
PLACE_SNR_DB = 60.0
# The claim end's position before its floor must lie this far from a frame edge on the bench's
# own samples, more than the device's and the model's detectors have been seen apart (0.15).
EDGE_MARGIN = 0.2
# With capture pinned, the idle frame ahead of the stimulus gives baseband frame 0, so the
# model's frame k is the device's frame k + 1.
DEVICE_OFFSET = 1
CASE_OF_SEED = {1: "written", 2: "late_frame", 3: "needed"}
# Baseband frame whose ADC frame carries the stop, from claim_end, and the capture end that
# follows from it, also from claim_end. The pass reads up to about ten frames below claim_end,
# because the claim keeps four lags beyond its window, so the needed case ends capture two bursts
# down, where the pass still waits for frames.
STOP_BB = {"written": 3, "late_frame": 0, "needed": -13}
CAPTURE_END = {"written": 0, "late_frame": 0, "needed": -16}
STOP_BOUND_CYCLES = 2_000       # from the stop to a CAPTURE_GAP completion


def case_of(seed):
    return CASE_OF_SEED.get(seed, CASE_OF_SEED[1 + (seed - 1) % len(CASE_OF_SEED)])


def test_mode(refine_win):
    """N 128 at B 96 kHz (R 1, OSR 2), one block, chirps of 128 samples and the pass at W_r."""
    mode = modes.Mode(fc_hz=60e3, cic_ratio=1, osr=2, n=128, lg=16, lpc=4, nblk=1, pilot_dp=2,
                      omp_o=2, modulation="qpsk", pre_len=128, post_len=128, refine_enable=True,
                      refine_win=refine_win)
    mode.s_max = min(32, mode.pilot_count // 4)
    modes.build_tables(mode)
    mode.sweep_delay = receiver.sweep_delay(mode)
    assert not mode.rule_violations(), mode.rule_violations()
    return mode


def stop_frame(mode, claim_end, case):
    """Stimulus frame that would give the baseband frame of the stop. Baseband frame m of the
    device comes from stimulus frame 2 R m - 1, see DEVICE_OFFSET."""
    return 2 * mode.cic_ratio * (claim_end + STOP_BB[case]) - 1


def claim_end_position(mode, t_pre_raw, t_post_raw):
    """The job record's claim_end with the pass (specification, Doppler estimate) from the
    detector's peak times in model frames, before the floor, for the postamble span and for the
    block reads. The margin ceil(rs_taps / 2) + 4 and the one past are added to both."""
    ratio = (t_post_raw - t_pre_raw) / mode.l_nom
    scale = ratio - 1
    t_pre = np.floor((t_pre_raw - mode.sweep_delay * scale) * 256 + 0.5) / 256
    t_post = np.floor((t_post_raw - mode.sweep_delay * scale) * 256 + 0.5) / 256
    margin = (mode.rs_taps + 1) // 2 + 4
    span = t_post + (mode.post_len + mode.refine_win + 4) * ratio + margin + 1
    rs_start = t_pre + (mode.d0 - mode.osr * mode.lpc) * ratio
    blocks = rs_start + (mode.nblk * (mode.n + mode.lg) - 1) * mode.osr * ratio + margin + 1
    return span, blocks
