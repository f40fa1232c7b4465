#!/usr/bin/env python3
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE))

import descriptor  # noqa: E402
import status_mode  # noqa: E402
from gen import PACKETS, WATCHDOG_CYCLES  # noqa: E402
from status_mode import check_interrupts, read_log  # noqa: E402

STATUS_AXI_ERROR = 4
STATUS_TIMEOUT = 6
COMMIT_RESULTS = (2, 3)  # pending, applied


def check_commits(checker, regs, build, count):
    """COMMIT_STATUS read right after each commit of the scene."""
    reads = [line.split() for line in (build / "events.txt").read_text().splitlines()
             if line.startswith("read")]
    if len(reads) != count:
        checker.fail(f"{len(reads)} COMMIT_STATUS reads logged, {count} planned")
    for fields in reads:
        result = regs.get("CommitStatus", "Result", int(fields[-1], 16))
        checker.rows.append(("commit", "result", str(result), f"at frame {fields[2]}"))
        if result not in COMMIT_RESULTS:
            checker.fail(f"watchdog commit at frame {fields[2]} gave result {result}")


def main():
    out = Path(sys.argv[1])
    started = status_mode.start_check(out, PACKETS)
    if started is None:
        return 1
    checker, regs, mode = started

    # scratch read error, write error on the LLR buffer, watchdog, then a clean packet
    checker.check_status(0, STATUS_AXI_ERROR, "packet 0 (scratch read SLVERR)")
    checker.check_status(1, STATUS_AXI_ERROR, "packet 1 (LLR write DECERR)")
    checker.check_status(2, STATUS_TIMEOUT, "packet 2 (watchdog)")
    checker.check_packet(3, 3)

    for slot in range(3):
        cpl = descriptor.unpack_completion(descriptor.read_dump(out / f"desc_{slot}.hex"))
        checker.rows.append((f"packet {slot}", "stopped job",
                             f"{cpl['blocks']} blocks, {cpl['llr_bytes']} LLR bytes",
                             f"{cpl['done_cycle'] - cpl['post_cycle']} cycles after the postamble"))
    # Every LLR write of descriptor 1 is refused, so no byte precedes the first refused burst.
    cpl = descriptor.unpack_completion(descriptor.read_dump(out / "desc_1.hex"))
    if cpl["llr_bytes"] != 0:
        checker.fail(f"packet 1: {cpl['llr_bytes']} LLR bytes reported, its first LLR burst "
                     f"was refused")
    cpl = descriptor.unpack_completion(descriptor.read_dump(out / "desc_2.hex"))
    if cpl["blocks"] >= mode.nblk:
        checker.fail(f"packet 2: {cpl['blocks']} blocks finished although the watchdog expired")
    if cpl["done_cycle"] - cpl["post_cycle"] < WATCHDOG_CYCLES:
        checker.fail(f"packet 2: completed {cpl['done_cycle'] - cpl['post_cycle']} cycles after "
                     f"its postamble, before a watchdog of {WATCHDOG_CYCLES} could expire")

    log = read_log(out / "irq.txt")
    read_errors, write_errors = (int(v) for v in log["mem_err_bursts"])
    checker.rows.append(("memory", "error bursts", f"{read_errors} read, {write_errors} write", ""))
    if read_errors == 0 or write_errors == 0:
        checker.fail("the memory answered no error on one of its windows, the scene did not run")
    check_interrupts(checker, regs, log, ("JobDone", "JobError"),
                     ("Overrun", "QueueFull", "RingError", "DescError", "NoPost", "CaptureGap"))
    check_commits(checker, regs, out, 2)
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
