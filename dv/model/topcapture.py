import numpy as np

import descriptor
import mode as modes
import plant
import receiver
import scene
import toptest
from topcheck import SCALE_TO_MODEL
from topscene import TIME_MASK, completion

SNR_DB = 15.0
WINDOW = (96, 127)              # W_r, drawn from this range
BIT_PERIOD_PS = 3150            # against the core clock's 3,000
CORE_PERIOD_PS = 3000
WAIT_CYCLES = 400_000
# Placement runs on a capture at this SNR, so the noise of the bench moves the claim end's
# position by a few hundredths of a sample at most.
PLACE_SNR_DB = 60.0
# A claim end's position before its floor must lie this far from a frame edge on the bench's
# own samples to be compared, more than the device's and the model's detectors have been seen
# apart (0.15).
EDGE_MARGIN = 0.2
# With capture pinned, the idle frame ahead of the stimulus gives baseband frame 0, so the
# model's frame k is the device's frame k + 1.
DEVICE_OFFSET = 1
FRAME_BITS = 64
FRAME_BYTES = 32
BURST_FRAMES = 8
STATUS_CAPTURE_GAP = 3
TIME_LIMIT = 0.25               # half an ADC frame at R 1, in samples


# MODE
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


def draw_mode(rng):
    """W_r drawn from WINDOW and the test mode at it."""
    window = int(rng.integers(WINDOW[0], WINDOW[1] + 1))
    return window, test_mode(window)


def case_of(case_of_seed, seed):
    cases = list(case_of_seed.values())
    return case_of_seed.get(seed, cases[(seed - 1) % len(cases)])


# SCENE
def placement_plant(mode, channel, lead_fb):
    """The channel at the placement SNR for a Python capture. The bench's plant dilates from the
    start of the stream and the Python plant from the start of the packet, so the lead's share
    of each path's dilation is added to its delay."""
    lead_s = lead_fb / mode.fb
    paths = [plant.Path(delay=p.delay + lead_s * p.scale, gain=p.gain, scale=p.scale,
                        fading_hz=p.fading_hz, fading_depth=p.fading_depth) for p in channel.paths]
    return plant.Plant(paths=paths, snr_db=np.full(8, PLACE_SNR_DB))


def write_bench(out, setting, mode, channel, seeds, packets, events, tail=(), dumps=""):
    """scene.txt with capture pinned and the test's events, config.txt with capture off, grid.txt
    and dumps.txt with the lines of dumps added. Returns the setup."""
    extra = [("pinned", 1), ("bit_period_ps", BIT_PERIOD_PS), *events,
             ("wait_cycles", WAIT_CYCLES), *tail]
    scene.write(out / "scene.txt", *seeds, channel, packets, setting.LEAD_FB, setting.GAP_FB,
                setting.TAIL_FB, SNR_DB, extra)
    setup = toptest.Setup(mode, [channel] * packets)
    toptest.host_config(setup, toptest.load_regs(), descriptors=packets, capture=False).save(
        out / "config.txt")
    (out / "grid.txt").write_text(f"{2 * mode.cic_ratio}\n")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, packets) + dumps)
    return setup


# DEVICE CHECKS
def check_times(checker, slot, names_times):
    """Completion times against the model's on the device's frame grid."""
    cpl = completion(checker, slot)
    for name, expected in names_times.items():
        offset = (cpl[name] & TIME_MASK) / 256 - expected - DEVICE_OFFSET
        checker.rows.append((f"packet {slot}", name, f"{offset:+.4f} samples from the model",
                             f"limit {TIME_LIMIT}"))
        if abs(offset) > TIME_LIMIT:
            checker.fail(f"packet {slot}: {name} {offset:+.4f} samples from the model's on the "
                         f"device grid", f"packet{slot}.{name}")


def check_gap_completion(checker, out, slot, coarse_scale, when):
    """A CAPTURE_GAP completion with the coarse scale, no block and no output. when is the
    completion's time for the row, in words."""
    cpl = completion(checker, slot)
    tag = f"packet {slot}"
    scale = cpl["ratio"] / 2 ** 32 - 1
    checker.rows.append((tag, "coarse scale", f"{scale:+.7f}", f"model {coarse_scale:+.7f}"))
    if abs(scale - coarse_scale) > SCALE_TO_MODEL:
        checker.fail(f"{tag}: scale {scale:+.7f} is {scale - coarse_scale:+.2e} from the "
                     f"model's coarse scale", f"packet{slot}.scale_model")
    checker.rows.append((tag, "completion", f"status {cpl['status']} with {cpl['blocks']} "
                         f"blocks, {when}",
                         f"{cpl['llr_count']} LLRs, {cpl['llr_bytes']} LLR bytes"))
    if cpl["status"] != STATUS_CAPTURE_GAP:
        checker.fail(f"{tag}: completion status {cpl['status']}, expected CAPTURE_GAP",
                     f"packet{slot}.status")
    for name in ("blocks", "llr_count", "llr_bytes", "cir_bytes"):
        if cpl[name] != 0:
            checker.fail(f"{tag}: completion field {name} is {cpl[name]} for a CAPTURE_GAP job",
                         f"packet{slot}.output_fields")
    for name in ("llr", "cir"):
        if any(descriptor.read_dump(out / f"{name}_{slot}.hex")):
            checker.fail(f"{tag}: the {name.upper()} buffer was written", f"packet{slot}.buffers")
    return cpl
