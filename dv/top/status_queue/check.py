#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE.parent / "status_errors"))
sys.path.insert(0, str(HERE))

import descriptor  # noqa: E402
import scene  # noqa: E402
import status_mode  # noqa: E402
from status_mode import check_interrupts, irq_bit, load_reference_run, read_log  # noqa: E402
import toptest  # noqa: E402
from gen import PACKETS, RING_LOG2, SLOTS  # noqa: E402
from topcheck import Checker  # noqa: E402

STATUS_OVERRUN = 2
OVERRUN_PACKET = 3


def check_before_posting(checker, regs, build):
    """Registers and interrupt causes logged just before the descriptors were posted."""
    reads = {}
    causes = None
    for line in (build / "events.txt").read_text().splitlines():
        kind, *_, seen, value = line.split()
        if kind == "read":
            reads[len(reads)] = int(value, 16)
            causes = int(seen, 16)
    if len(reads) != 3 or causes is None:
        checker.fail(f"{len(reads)} register reads logged before posting, 3 planned")
        return
    status, head, job = reads[0], reads[1], reads[2]
    checker.rows.append(("before posting", "STATUS", f"{status:08x}",
                         f"DESC_HEAD {head:08x}, JOB_STATUS {job:08x}, causes {causes:08x}"))
    if regs.get("Status", "JobActive", status):
        checker.fail(f"STATUS {status:08x}: a job runs without a descriptor")
    if not regs.get("Status", "ClaimsHeld", status):
        checker.fail(f"STATUS {status:08x}: no claim held while four jobs wait")
    if regs.get("DescHead", "Index", head) != 0:
        checker.fail(f"DESC_HEAD {head:08x} moved before any descriptor was posted")
    for name in ("NoDesc", "QueueFull", "Overrun"):
        if not causes & irq_bit(regs, name):
            checker.fail(f"interrupt cause {name} not seen before posting, causes {causes:08x}")
    if causes & irq_bit(regs, "JobDone"):
        checker.fail(f"a job completed before any descriptor was posted, causes {causes:08x}")


def main():
    out = Path(sys.argv[1])
    setting = scene.read(out / "scene.txt")
    mode = status_mode.test_mode(ring_log2=RING_LOG2)
    setup, frames, clean_frames = load_reference_run()(out, mode, setting)
    statuses = [r.status for r in setup.results]
    if frames != clean_frames or statuses != ["ok"] * PACKETS:
        print(f"FAIL scenario: model statuses {statuses}, {frames} and {clean_frames} frames")
        return 1
    toptest.save_expected(setup, out, {"expected_jobs": len(SLOTS)})
    checker = Checker(out)
    regs = toptest.load_regs()

    # queued jobs, the overrun job, and the packet after the dropped one
    for packet, slot in SLOTS.items():
        if packet == OVERRUN_PACKET:
            checker.check_status(slot, STATUS_OVERRUN, f"packet {packet} (ring overrun)")
            cpl = descriptor.unpack_completion(descriptor.read_dump(out / f"desc_{slot}.hex"))
            checker.rows.append((f"packet {packet}", "overrun job",
                                 f"{cpl['blocks']} blocks, {cpl['llr_bytes']} LLR bytes", ""))
            if cpl["blocks"] != 0 or cpl["llr_bytes"] != 0:
                checker.fail(f"packet {packet}: an OVERRUN job processed {cpl['blocks']} blocks")
        else:
            checker.check_packet(packet, slot)

    check_before_posting(checker, regs, out)
    check_interrupts(checker, regs, read_log(out / "irq.txt"),
                     ("JobDone", "JobError", "NoDesc", "QueueFull", "Overrun"),
                     ("RingError", "DescError", "NoPost", "CaptureGap"))
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
