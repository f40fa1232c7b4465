#!/usr/bin/env python3
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE.parent / "status_errors"))
sys.path.insert(0, str(HERE))

import status_mode  # noqa: E402
from gen import PACKETS, STATUS_DESC_ERROR, STEPS  # noqa: E402
from status_mode import check_interrupts, read_log  # noqa: E402

FAILED_FETCHES = 2


def read_events(path):
    """Lines of events.txt: kind, planned frame, frame, cycle, COMMIT_PTR_LO, STATUS, the causes
    seen so far and the value read."""
    rows = []
    for line in path.read_text().splitlines():
        kind, _, frame, cycle, _, status, _, value = line.split()
        rows.append({"kind": kind, "frame": int(frame), "cycle": int(cycle),
                     "status": int(status, 16), "value": int(value, 16)})
    return rows


def check_steps(checker, rows):
    """Each read against the bit it expects, and STATUS.DESC_ERROR after every step up to the
    good fetch, while the error is held."""
    if len(rows) != len(STEPS):
        checker.fail(f"{len(rows)} host steps logged, {len(STEPS)} planned")
        return
    held = True
    for (kind, register, bit, expected, why), row in zip(STEPS, rows):
        if kind == "mend":
            held = False
        if kind == "read":
            got = (row["value"] >> bit) & 1
            checker.rows.append(("host", f"{register} bit {bit}", str(got),
                                 f"expected {expected}, {why}, cycle {row['cycle']}"))
            if got != expected:
                checker.fail(f"{register} bit {bit} reads {got} {why} (cycle {row['cycle']}), "
                             f"expected {expected}")
        if held and kind != "clear":
            got = (row["status"] >> STATUS_DESC_ERROR) & 1
            if not got:
                checker.fail(f"STATUS.DESC_ERROR reads 0 with the error held ({why})")


def main():
    out = Path(sys.argv[1])
    started = status_mode.start_check(out, PACKETS)
    if started is None:
        return 1
    checker, regs, _ = started

    check_steps(checker, read_events(out / "events.txt"))
    checker.check_packet(0, 0)

    # final STATUS after the job, and the two refused fetches
    log = read_log(out / "irq.txt")
    status = int(log["status"][0], 16)
    read_errors = int(log["mem_err_bursts"][0])
    checker.rows.append(("end", "STATUS", f"{status:08x}", f"{read_errors} refused reads"))
    if (status >> STATUS_DESC_ERROR) & 1:
        checker.fail(f"STATUS {status:08x} after the job keeps DESC_ERROR")
    if read_errors != FAILED_FETCHES:
        checker.fail(f"{read_errors} reads refused by the memory, the scene plants "
                     f"{FAILED_FETCHES} descriptor fetches")
    check_interrupts(checker, regs, log, ("JobDone", "DescError"),
                     ("Overrun", "QueueFull", "RingError", "NoPost", "CaptureGap", "JobError"))
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
