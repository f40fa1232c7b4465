#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "status_errors"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import descriptor  # noqa: E402
import refine  # noqa: E402
import setting  # noqa: E402
import toprefine  # noqa: E402
import toptest  # noqa: E402
from status_mode import check_interrupts, read_log  # noqa: E402
from topcheck import Checker  # noqa: E402
from topscene import STATUS_CLAIMS_HELD, TIME_MASK, check_written_back, completion  # noqa: E402

STATUS_OVERRUN = 2
# Frames kept between the failed burst and either end of the span it must lie in, for the
# device's capture offset to the model's time base.
SPAN_MARGIN = 8


def error_bursts(out):
    """Cycles of the ring B responses that were not OKAY."""
    return [int(line.split()[1]) for line in (out / "ring_bursts.txt").read_text().splitlines()
            if line.startswith("b ") and int(line.split()[2]) != 0]


def check_placement(checker, out, mode, frame):
    """The failed burst lies in the postamble span past the postamble's end, and its error
    arrived after the job's first ring read."""
    info = checker.meta["packets"][0]
    cpl = completion(checker, 0)
    offset = (cpl["t_post"] & TIME_MASK) / 256 - info["job_t_post"] if cpl["t_post"] else 0.0
    post_end = info["job_t_post"] + offset + mode.post_len
    span_end = refine.postamble_span_end(mode, info["job_t_post"] + offset, info["coarse_scale"])
    checker.rows.append(("ring error", "frames", f"{frame} to {frame + setting.BURST_FRAMES - 1}",
                         f"postamble ends at {post_end:.1f}, span at {span_end}, "
                         f"offset to the model {offset:+.3f}"))
    if not (post_end + SPAN_MARGIN <= frame
            and frame + setting.BURST_FRAMES + SPAN_MARGIN <= span_end):
        checker.fail("the failed burst lies outside the postamble span past the postamble, "
                     "the scene did not run")

    errors = error_bursts(out)
    first_read = int(read_log(out / "irq.txt")["ring_read_first"][0])
    active = toprefine.first(toprefine.read_watch(out / "job_watch.txt"), "active")
    if len(errors) != 1 or first_read == 0:
        checker.fail(f"{len(errors)} failed ring bursts, first ring read at cycle {first_read}, "
                     f"the scene did not run")
        return
    seen = f"{errors[0] - active['cycle']}" if active else "no"
    checker.rows.append(("ring error", "B response", f"cycle {errors[0]}",
                         f"{errors[0] - first_read} cycles after the job's first ring read, "
                         f"{seen} cycles after the host saw the job active"))
    if errors[0] <= first_read:
        checker.fail("the failed burst was answered before the job's first ring read, the scene "
                     "did not run")


def check_overrun(checker, out):
    """OVERRUN with no block and no output, as for the same error while the job is queued."""
    cpl = completion(checker, 0)
    checker.rows.append(("packet 0", "completion", f"status {cpl['status']}, {cpl['blocks']} blocks",
                         f"{cpl['llr_count']} LLRs, {cpl['llr_bytes']} LLR bytes"))
    if cpl["status"] != STATUS_OVERRUN:
        checker.fail(f"packet 0: completion status {cpl['status']}, expected OVERRUN after a "
                     f"failed ring write in its postamble span")
    for name in ("blocks", "llr_count", "llr_bytes", "cir_bytes"):
        if cpl[name] != 0:
            checker.fail(f"packet 0: completion field {name} is {cpl[name]} for an OVERRUN job")
    for name in ("llr", "cir"):
        if any(descriptor.read_dump(out / f"{name}_0.hex")):
            checker.fail(f"packet 0: the {name.upper()} buffer was written")


def check_counters(checker, out, regs):
    log = read_log(out / "irq.txt")
    _, frames, packets = (int(v) for v in log["drop_counts"])
    status = int(log["status"][0], 16)
    checker.rows.append(("drop counters", "DROP_FRAMES", str(frames),
                         f"DROP_PACKETS {packets}, STATUS {status:08x}"))
    if frames != setting.BURST_FRAMES:
        checker.fail(f"DROP_FRAMES {frames}, expected {setting.BURST_FRAMES}")
    if packets != 0:
        checker.fail(f"DROP_PACKETS {packets}, no packet is dropped")
    if (status >> STATUS_CLAIMS_HELD) & 1:
        checker.fail(f"a claim is still held after the job, STATUS {status:08x}")
    check_interrupts(checker, regs, log, ("JobDone", "JobError", "RingError", "Overrun"),
                     ("QueueFull", "DescError", "NoPost", "CaptureGap"))


def main():
    out = testscript.folder()
    frame, window, gain = (int(v) for v in (out / "error.txt").read_text().split())
    mode = setting.test_mode(window)
    mode.llr_gain = gain / 256
    setup, problems = toprefine.reference_run(out, mode)
    if len(setup.results) != setting.PACKETS:
        problems.append(f"the model found {len(setup.results)} packets")
    for text in problems:
        print("FAIL scenario: " + text)
    if problems:
        return 1

    toptest.save_expected(setup, out, {"expected_jobs": setting.PACKETS})
    checker = Checker(out)
    if not check_written_back(checker, [0]):
        return checker.verdict()
    check_placement(checker, out, mode, frame)
    check_overrun(checker, out)
    check_counters(checker, out, toptest.load_regs())
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
