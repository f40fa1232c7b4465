#!/usr/bin/env python3
import importlib.util
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import descriptor  # noqa: E402
import scene  # noqa: E402
import setting  # noqa: E402
import toptest  # noqa: E402
import topscene  # noqa: E402
from topcheck import Checker  # noqa: E402

# half an ADC frame at R 2, in samples
TIME_SPREAD = 0.125
# Frames of the claim edge that are left out of the comparison, because the claim is computed
# from the refined peak times of the completion and not from the detector's own.
EDGE = 8
# Frames past the committed pointer that the writer may already have sent
IN_FLIGHT = 64
# Of the frames that the writer reached before the descriptor, this share must have changed.
CHANGED_BEFORE_CLAIM = 0.9


def ring_frames(path):
    raw = descriptor.read_dump(path)
    return np.frombuffer(raw, dtype=np.uint8).reshape(-1, setting.FRAME_BYTES)


def check_ring(checker, mode, events):
    """Frames of the held job's claim unchanged from before the wrap until the descriptor came,
    while the ring did wrap onto the frames just older than the claim."""
    cpl = topscene.completion(checker, 0)
    ratio = cpl["ratio"] / 2 ** 32
    t_pre = (cpl["t_pre"] & topscene.TIME_MASK) / 256
    t_post = (cpl["t_post"] & topscene.TIME_MASK) / 256
    start, end = setting.claim(mode, t_pre, t_post, ratio)
    size = 1 << setting.RING_LOG2
    early = ring_frames(checker.build / setting.DUMP_EARLY)
    late = ring_frames(checker.build / setting.DUMP_LATE)
    first_read = int(np.floor(t_pre - mode.refine_win * ratio)) - mode.rs_taps // 2
    if first_read < start + EDGE:
        checker.fail(f"the preamble span reads from frame {first_read}, before the checked part "
                     f"of the claim at {start + EDGE}")

    inside = np.arange(start + EDGE, end - EDGE)
    changed = int(np.sum(np.any(early[inside % size] != late[inside % size], axis=1)))
    # frames still in the ring at the early read that the writer had to replace before the post
    dumped = [e for e in events if e.kind == "dump"][0]
    before = np.arange(max(end, dumped.commit) + IN_FLIGHT - size, start - EDGE)
    moved = float(np.mean(np.any(early[before % size] != late[before % size], axis=1)))
    checker.rows.append(("packet 0", "claim", f"[{start}, {end}) from the completion",
                         f"{changed} of {len(inside)} frames inside changed, {moved:.3f} of the "
                         f"{len(before)} frames before it"))
    if changed:
        checker.fail(f"packet 0: {changed} frames of its claim changed while it waited")
    if moved < CHANGED_BEFORE_CLAIM:
        checker.fail(f"only {moved:.3f} of the frames before the claim were rewritten, "
                     f"the ring did not wrap onto it")

    # state when the descriptor was posted
    post = [e for e in events if e.kind == "write"][0]
    checker.rows.append(("descriptor 0", "posted", f"frame index {post.commit} committed",
                         f"STATUS {post.status:08x}, causes {post.causes:03x}"))
    if post.commit < start + size:
        checker.fail(f"the committed pointer {post.commit} had not passed the claim start plus "
                     f"the ring ({start + size}) when the descriptor was posted")
    if (post.status >> topscene.STATUS_JOB_ACTIVE) & 1:
        checker.fail("a job was running when the descriptor was posted")
    if not (post.status >> topscene.STATUS_CLAIMS_HELD) & 1:
        checker.fail("no claim was held while the job waited")
    topscene.check_irq(checker, post.causes, {topscene.IRQ_NO_DESC: True,
                                              topscene.IRQ_OVERRUN: True}, "before the post")


def drop_counter_checks():
    """The drop counter checks of status_queue, which count the lost frames from the ring
    writer's bursts on AXI."""
    path = Path(__file__).resolve().parents[1] / "status_queue" / "check.py"
    spec = importlib.util.spec_from_file_location("status_queue_check", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.check_drop_counters


def main():
    out = testscript.folder()
    mode = setting.test_mode()
    setup, same_length = topscene.reference_run(out, mode, scene.read(out / "scene.txt"))

    problems = [] if same_length else ["noisy and noise-free captures differ in length"]
    statuses = [(r.status, r.refine) for r in setup.results]
    print(f"model: {len(statuses)} packets, {statuses}")
    if statuses != [("ok", "ok")] * setting.PACKETS:
        problems.append(f"model packets {statuses}, expected one refined packet")
    else:
        for r, sent in zip(setup.results, setup.scene.packets):
            problems += topscene.model_quality(r, sent.bits)
    for text in problems:
        print("FAIL scenario: " + text)
    if problems:
        return 1

    toptest.save_expected(setup, out, {"expected_jobs": setting.PACKETS})
    checker = Checker(out)
    for packet in range(setting.PACKETS):
        checker.check_packet(packet, packet)
    check_ring(checker, mode, topscene.read_events(out))
    irq = topscene.read_irq(out)
    topscene.check_irq(checker, irq["irq_causes"], {topscene.IRQ_JOB_DONE: True,
                                                    topscene.IRQ_JOB_ERROR: False,
                                                    topscene.IRQ_NO_POST: False})
    offsets = []
    for packet, r in enumerate(setup.results):
        offsets += [(f"packet {packet} t_pre", packet, "t_pre", r.job_t_pre),
                    (f"packet {packet} t_post", packet, "t_post", r.job_t_post)]
    topscene.check_time_offsets(checker, offsets, TIME_SPREAD)
    # every packet gets its job, and the writer loses frames while the job waits
    if drop_counter_checks()(checker, out, setting.RING_LOG2, mode.cic_ratio, 0) == 0:
        checker.fail("no frame was lost, the writer never reached the held claim")
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
