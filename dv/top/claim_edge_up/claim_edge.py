import numpy as np

import descriptor
import mode as modes
import scene
import status_mode
import toprefine
import toptest
from topcheck import Checker

SNR_DB = 15.0
PATHS = 4
LEAD_FB = 240          # the preamble span reads W_r + rs_taps / 2 samples ahead of the preamble
# The postamble window reaches this far past the detector's 1% (d), so a plant at 0.99% puts the
# postamble about two samples inside its edge.
POST_MARGIN = 2
SCALE = 0.0099
SCALE_SPREAD = 5e-5
# The descriptor is posted once the writer has run this many frames past the end of the ring
# from the claim start, so it has been refused bursts for a while.
PRESS_FRAMES = 200
JOB_FRAMES = 700       # frames played after the posting, for the pass and the block
INTERVAL_TO_MODEL = 0.025
PLANT_LIMIT = 1e-4
STATUS_OK = 0


def test_mode():
    """The e2e mode with one block, hyperbolic references, W_r at the REFINE rule's lower bound
    and the smallest ring that the rule allows for the widened claim."""
    mode = modes.Mode(fc_hz=60.5e3, cic_ratio=2, osr=2, n=256, lg=32, lpc=8, nblk=1, pilot_dp=4,
                      omp_o=2, modulation="qpsk", pre_len=128, post_len=128, refine_enable=True,
                      post_margin=POST_MARGIN)
    mode.refine_win = mode.osr * mode.lg + modes.REFINE_COARSE_ERROR
    mode.s_max = mode.pilot_count // 4
    modes.build_tables(mode)
    modes.use_hfm(mode)
    mode.ring_log2 = 7
    while mode.rule_violations() == ["refine"]:
        mode.ring_log2 += 1
    assert not mode.rule_violations(), mode.rule_violations()
    return mode


def window_edges(mode):
    """Offsets of the postamble window from the preamble peak."""
    half = mode.l_nom * 10486 // 2 ** 20 + 1 + mode.post_margin
    return mode.l_nom - half, mode.l_nom + half


def claim_start(mode, t_pre):
    """Widened claim start of a packet with the pass, in frames."""
    margin = (2 * ((mode.rs_taps + 1) // 2) + 4 + abs(int(round(mode.sweep_delay * 256))) // 2 ** 14
              + mode.refine_win + mode.refine_win // 64)
    return 8 * ((int(np.floor(t_pre)) - margin) // 8)


def generate(out, seed, sign):
    regs = toptest.load_regs()
    rng = np.random.default_rng(seed + (1500 if sign > 0 else 1600))
    mode = test_mode()
    scale = sign * (SCALE + rng.uniform(-SCALE_SPREAD, SCALE_SPREAD))
    channel = toptest.standard_plants(mode, 1, rng, scale=scale, snr_db=SNR_DB, paths=PATHS)[0]
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))

    # The capture starts a few frames before the stimulus, so the claim start is taken from
    # the transmit time, and PRESS_FRAMES covers the difference.
    frames_per_fb = 2 * mode.cic_ratio
    press = claim_start(mode, LEAD_FB) + 2 ** mode.ring_log2 + PRESS_FRAMES
    packet_end = LEAD_FB + int(np.ceil(mode.packet_fb * (1 + abs(scale))))
    tail = press + JOB_FRAMES - packet_end
    mode.llr_gain = toprefine.model_llr_gain(mode, [channel], seed, LEAD_FB, tail, tail)
    events = [("event", f"{press * frames_per_fb} read {regs.offset(name):x}")
              for name in ("Status", "DropFrames", "DescHead")]
    events.append(("event", f"{press * frames_per_fb} write {regs.offset('DescTail'):x} "
                            f"{regs.pack('DescTail', Index=1):x}"))
    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, 1, LEAD_FB, tail, tail, SNR_DB,
                extra=events)
    (out / "gain.txt").write_text(f"{mode.llr_gain * 256:.0f}\n")

    setup = toptest.Setup(mode, [channel])
    toptest.host_config(setup, regs, descriptors=0).save(out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, 1))
    print(f"ring 2^{mode.ring_log2}, W_r {mode.refine_win}, L_nom {mode.l_nom}, window "
          f"{window_edges(mode)}, plant {scale:+.6f}, descriptor posted at frame {press}, "
          f"LLR gain {mode.llr_gain * 256:.0f}/256")


def check_edge(checker, mode, info, sign):
    """The model's coarse interval lies within three samples of the window's far edge."""
    interval = mode.l_nom * (1 + info["coarse_scale"])
    edge = window_edges(mode)[1 if sign > 0 else 0]
    checker.rows.append(("packet 0", "postamble", f"{interval:.2f} samples after the preamble",
                         f"window edge at {edge}"))
    if not 0 <= sign * (edge - interval) <= 3:
        checker.fail(f"the model's postamble lies {sign * (edge - interval):.2f} samples inside "
                     f"the window's edge, the scene wants it within 3")


def check_press(checker, regs, out):
    """Before the posting the job held its claim with no descriptor and the writer had been
    refused bursts, and afterwards only the expected causes were raised."""
    reads = [line.split() for line in (out / "events.txt").read_text().splitlines()
             if line.startswith("read")]
    if len(reads) != 3:
        checker.fail(f"{len(reads)} register reads logged before the posting, 3 planned")
        return
    status, dropped, head = (int(fields[-1], 16) for fields in reads)
    causes = int(reads[-1][-2], 16)
    checker.rows.append(("before posting", "STATUS", f"{status:08x}",
                         f"DROP_FRAMES {dropped}, DESC_HEAD {head:08x}, causes {causes:08x}"))
    if regs.get("Status", "JobActive", status) or not regs.get("Status", "ClaimsHeld", status):
        checker.fail(f"STATUS {status:08x}: expected the claim held and no job running")
    if dropped == 0:
        checker.fail("no ring burst was refused before the posting, the writer never reached "
                     "the claim")
    if regs.get("DescHead", "Index", head) != 0:
        checker.fail(f"DESC_HEAD {head:08x} moved before the descriptor was posted")


def check(out, sign):
    mode = test_mode()
    mode.llr_gain = int((out / "gain.txt").read_text()) / 256
    setup, problems = toprefine.reference_run(out, mode)
    for text in problems:
        print("FAIL scenario: " + text)
    if problems:
        return 1
    toptest.save_expected(setup, out, {"expected_jobs": 1})
    checker = Checker(out)
    regs = toptest.load_regs()
    check_edge(checker, mode, checker.meta["packets"][0], sign)
    cpl = descriptor.unpack_completion(descriptor.read_dump(out / "desc_0.hex"))
    if cpl["status"] != STATUS_OK:
        checker.fail(f"packet 0: completion status {cpl['status']}, expected OK")
    checker.check_packet(0, 0, status_ok=False)
    toprefine.check_refined(checker, 0, 0, INTERVAL_TO_MODEL, PLANT_LIMIT)
    check_press(checker, regs, out)
    status_mode.check_interrupts(checker, regs, status_mode.read_log(out / "irq.txt"),
                                 ("JobDone", "NoDesc", "Overrun"),
                                 ("JobError", "RingError", "QueueFull", "DescError", "NoPost",
                                  "CaptureGap"))
    return checker.verdict()
