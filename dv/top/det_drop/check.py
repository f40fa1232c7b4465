#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE.parent / "status_errors"))
sys.path.insert(0, str(HERE))

import receiver  # noqa: E402
import scene  # noqa: E402
import setting  # noqa: E402
import toptest  # noqa: E402
import topscene  # noqa: E402
from status_mode import check_interrupts, read_log  # noqa: E402
from topcheck import Checker  # noqa: E402

# half an ADC frame at R 2, in samples
TIME_SPREAD = 0.125
SLOTS = 2


def slot_timeline(mode, bb):
    """The detector's two packet slots replayed on the model's correlations: preamble peaks,
    blanking up to the newest packet's window, a close at a postamble peak in the window or at
    the window's end, and a drop for a preamble that finds both slots open. Returns the
    preamble positions that opened a packet and those that were dropped."""
    mask = [c for c in range(bb.shape[1]) if (mode.det_mask >> c) & 1]
    x = bb[:, mask].sum(axis=1)
    pre, post = mode.tables["pre"], mode.tables["post"]
    c_pre, e_pre = receiver.correlate(x, pre)
    c_post, e_post = receiver.correlate(x, post)
    e_ref_pre, e_ref_post = np.sum(np.abs(pre) ** 2), np.sum(np.abs(post) ** 2)
    limit = len(x) - max(mode.pre_len, mode.post_len)
    opened, dropped, open_until = [], [], []
    cursor = 0
    while cursor < limit:
        peak = receiver.find_peak(c_pre, e_pre, e_ref_pre, mode.det_theta, mode.det_hold,
                                  cursor, limit)
        if peak is None:
            break
        open_until = [end for end in open_until if end >= peak]
        if len(open_until) >= SLOTS:
            dropped.append(peak)
            cursor = peak + mode.det_hold + 1
            continue
        low, high = setting.windows(mode, peak)
        found = receiver.find_peak(c_post, e_post, e_ref_post, mode.det_theta, mode.det_hold,
                                   low, high + 1)
        open_until.append(high if found is None else found)
        opened.append(peak)
        cursor = int(np.ceil(low))
    return opened, dropped


def main():
    out = Path(sys.argv[1])
    mode = setting.test_mode()
    setup, same_length = topscene.reference_run(out, mode, scene.read(out / "scene.txt"))
    opened, dropped = slot_timeline(mode, setup.bb)
    print(f"bench: preambles opening a packet at {opened}, dropped at {dropped}")

    # model: packets 0 and 1 time out, packet 2 is the one the slots drop, packet 3 decodes
    problems = [] if same_length else ["noisy and noise-free captures differ in length"]
    statuses = [r.status for r in setup.results]
    print(f"model: {len(statuses)} packets, {statuses}")
    if statuses != ["no_postamble", "no_postamble", "ok", "ok"]:
        problems.append(f"model packets {statuses}, expected two without postamble, then two")
    if len(opened) != setting.JOBS or len(dropped) != 1:
        problems.append(f"{len(opened)} packets opened and {len(dropped)} dropped, the scene "
                        f"plans {setting.JOBS} and 1")
    if not problems:
        problems += topscene.model_quality(setup.results[3], setup.scene.packets[3].bits)
    for text in problems:
        print("FAIL scenario: " + text)
    if problems:
        return 1

    toptest.save_expected(setup, out, {"expected_jobs": setting.JOBS})
    checker = Checker(out)
    regs = toptest.load_regs()
    model = setup.results
    topscene.check_no_postamble(checker, 0, "packet 0", model[0].t_pre)
    topscene.check_no_postamble(checker, 1, "packet 1", model[1].t_pre)
    checker.check_packet(3, 2)
    topscene.check_time_offsets(checker, [
        ("packet 0 t_pre", 0, "t_pre", model[0].t_pre),
        ("packet 1 t_pre", 1, "t_pre", model[1].t_pre),
        ("packet 3 t_pre", 2, "t_pre", model[3].job_t_pre),
        ("packet 3 t_post", 2, "t_post", model[3].job_t_post),
    ], TIME_SPREAD)

    # every dropped packet counts once in DROP_PACKETS
    log = read_log(out / "irq.txt")
    _, frames, packets = (int(v) for v in log["drop_counts"])
    checker.rows.append(("drop counters", "DROP_PACKETS", str(packets),
                         f"{len(dropped)} dropped by the slots, DROP_FRAMES {frames}"))
    if packets != len(dropped):
        checker.fail(f"DROP_PACKETS {packets}, the detector's slots drop {len(dropped)}")
    if frames != 0:
        checker.fail(f"DROP_FRAMES {frames}, no ring frame is lost in the scene")
    check_interrupts(checker, regs, log, ("JobDone", "JobError", "NoPost", "QueueFull"),
                     ("Overrun", "RingError", "DescError", "CaptureGap", "NoDesc"))
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
