#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "status_errors"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import benchtest  # noqa: E402
import descriptor  # noqa: E402
import setting  # noqa: E402
import toptest  # noqa: E402
from status_mode import check_interrupts, read_log  # noqa: E402
from topcheck import Checker  # noqa: E402
from topscene import STATUS_CLAIMS_HELD, STATUS_JOB_ACTIVE, completion  # noqa: E402

STATUS_OK = 0
STATUS_CAPTURE_GAP = 3
# The stop may lie this far from the planned samples after the postamble event, because the
# host sees the close in STATUS a few cycles after it.
STOP_RANGE = (36, 41)


def read_stop(out):
    """Rows of capture_stop.txt by name: cycle, ADC frame and, where logged, COMMIT_PTR_LO and
    STATUS."""
    rows = {}
    for line in (out / "capture_stop.txt").read_text().splitlines():
        name, *fields = line.split()
        values = [int(fields[0]), int(fields[1])] + [int(v, 16) for v in fields[2:]]
        rows[name] = values
    return rows


def check_stop(checker, rows, mode):
    """The capture stopped 36 to 41 samples after the postamble event, and the job completed
    within the bound after the stop."""
    cpl = completion(checker, 0)
    if not {"close", "stop", "after"} <= set(rows):
        checker.fail(f"capture_stop.txt holds {sorted(rows)}, the stop was not played")
        return
    stop_cycle, stop_frame = rows["stop"][:2]
    close_cycle, close_frame = rows["close"][:2]
    cycles_per_sample = (stop_cycle - close_cycle) / (stop_frame - close_frame) * 2 * mode.cic_ratio
    after_post = (stop_cycle - cpl["post_cycle"]) / cycles_per_sample
    latency = cpl["done_cycle"] - stop_cycle
    checker.rows.append(("capture stop", "CTRL write", f"{after_post:.2f} samples after the "
                         f"postamble event", f"COMMIT_PTR_LO {rows['after'][2]}, "
                         f"STATUS {rows['after'][3]:08x}"))
    checker.rows.append(("capture stop", "completion", f"{latency} cycles after the stop",
                         f"bound {setting.BOUND_CYCLES}"))
    if not STOP_RANGE[0] <= after_post <= STOP_RANGE[1]:
        checker.fail(f"capture stopped {after_post:.2f} samples after the postamble event, the "
                     f"scene wants {STOP_RANGE[0]} to {STOP_RANGE[1]}")
    if not 0 < latency <= setting.BOUND_CYCLES:
        checker.fail(f"packet 0: completed {latency} cycles after the capture stop, bound "
                     f"{setting.BOUND_CYCLES}")


def check_capture_gap(checker, out):
    """CAPTURE_GAP with no block and no LLR."""
    cpl = completion(checker, 0)
    checker.rows.append(("packet 0", "completion", f"CAPTURE_GAP with {cpl['blocks']} blocks",
                         f"{cpl['llr_count']} LLRs, {cpl['llr_bytes']} LLR bytes"))
    for name in ("blocks", "llr_count", "llr_bytes"):
        if cpl[name] != 0:
            checker.fail(f"packet 0: completion field {name} is {cpl[name]} for a CAPTURE_GAP job")
    if any(descriptor.read_dump(out / "llr_0.hex")):
        checker.fail("packet 0: the LLR buffer was written")


def check_outcome(checker, out, refined, no_peak):
    """With the pass, the job is decoded on its coarse values with the pass skipped and counted,
    or it ends CAPTURE_GAP. Without the pass it is decoded."""
    status = completion(checker, 0)["status"]
    checker.rows.append(("packet 0", "outcome", f"status {status}", f"REFINE_NO_PEAK {no_peak}, "
                         f"pass {'enabled' if refined else 'disabled'}"))
    if status == STATUS_OK:
        checker.check_packet(0, 0)
        if no_peak != int(refined):
            checker.fail(f"REFINE_NO_PEAK {no_peak} after a decoded job, expected {int(refined)}")
    elif status == STATUS_CAPTURE_GAP and refined:
        check_capture_gap(checker, out)
    else:
        expected = "OK with the pass skipped, or CAPTURE_GAP" if refined else "OK"
        checker.fail(f"packet 0: completion status {status}, expected {expected}")


def main():
    out = testscript.folder()
    window, gain, _ = (int(v) for v in (out / "stop.txt").read_text().split())

    # The decoded outcome keeps the coarse values, so the model runs without the pass.
    mode = setting.test_mode(0)
    mode.llr_gain = gain / 256
    setup = toptest.Setup(mode, [])
    problems = benchtest.reference(out, setup) + benchtest.decoded(setup)
    if benchtest.report(problems):
        return 1

    toptest.save_expected(setup, out, {"expected_jobs": setting.PACKETS})
    checker = Checker(out)
    if completion(checker, 0)["done_cycle"] == 0:
        checker.fail("packet 0: no completion written back after the capture stop")
        return checker.verdict()
    log = read_log(out / "irq.txt")
    check_stop(checker, read_stop(out), mode)
    check_outcome(checker, out, window > 0, int(log["refine_no_peak"][0]))
    status = int(log["status"][0], 16)
    if (status >> STATUS_CLAIMS_HELD) & 1 or (status >> STATUS_JOB_ACTIVE) & 1:
        checker.fail(f"a job or a claim is still held after the completion, STATUS {status:08x}")
    check_interrupts(checker, toptest.load_regs(), log, ("JobDone",), ("NoPost", "RingError"))
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
