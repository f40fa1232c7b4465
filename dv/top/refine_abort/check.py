#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import setting  # noqa: E402
import toprefine  # noqa: E402
import toptest  # noqa: E402
from topcheck import Checker  # noqa: E402

# Refined interval against the model's, in samples, as in dop_scale. Moving the model's coarse
# peaks by up to 0.2 samples moved its refined interval by up to 0.0144 samples in this mode.
INTERVAL_TO_MODEL = 0.025
PLANT_LIMIT = 1e-4
DRAIN_CYCLES = 2000    # from the abort write to the job's end, the pass drains one span at most


def check_abort(checker, rows):
    """The abort fell in the pass, the job ended ABORTED with no block, and no claim was left."""
    cpl = toprefine.completion(checker, 0)
    active, before = toprefine.first(rows, "active"), toprefine.first(rows, "before_abort")
    abort, inactive = toprefine.first(rows, "abort"), toprefine.first(rows, "inactive")
    free = toprefine.first(rows, "claims_free")
    checker.rows.append(("packet 0", "completion", f"status {cpl['status']}, {cpl['blocks']} blocks",
                         f"{cpl['llr_bytes']} LLR bytes, {cpl['cir_bytes']} CIR bytes"))
    if cpl["status"] != toprefine.STATUS_ABORTED:
        checker.fail(f"packet 0: completion status {cpl['status']}, expected ABORTED")
    if cpl["blocks"] or cpl["llr_bytes"] or cpl["cir_bytes"] or cpl["llr_count"]:
        checker.fail("packet 0: the aborted job processed a block or wrote output")
    if None in (active, before, abort, inactive):
        checker.fail("packet 0: the host did not see the job start, abort and end")
        return
    active_ok = (before["status"] >> 2) & 1 and (before["job"] >> 4) & 15 == 0
    in_pass = active_ok and before["ratio"] == active["ratio"]
    checker.rows.append(("packet 0", "abort", f"{abort['cycle'] - active['cycle']} cycles after the start",
                         f"ratio still coarse {before['ratio'] == active['ratio']}, job ended "
                         f"{inactive['cycle'] - abort['cycle']} cycles after the abort"))
    if not in_pass:
        checker.fail("packet 0: the job was not in its pass when the host aborted it")
    if inactive["cycle"] - abort["cycle"] > DRAIN_CYCLES:
        checker.fail(f"packet 0: the job ended {inactive['cycle'] - abort['cycle']} cycles after the abort")
    if inactive["no_peak"] != 0:
        checker.fail(f"packet 0: REFINE_NO_PEAK {inactive['no_peak']} after an abort")
    if free is None:
        checker.fail("packet 0: CLAIMS_HELD stayed set after the aborted job until the next job")
    else:
        checker.rows.append(("packet 0", "claims", f"free {free['cycle'] - inactive['cycle']} cycles "
                             "after the job ended", f"STATUS {free['status']:08x}"))


def main():
    out = testscript.folder()
    mode = setting.test_mode()
    mode.llr_gain = int((out / "gain.txt").read_text()) / 256
    setup, problems = toprefine.reference_run(out, mode)
    for text in problems:
        print("FAIL scenario: " + text)
    if problems:
        return 1

    toptest.save_expected(setup, out, {"expected_jobs": setting.PACKETS})
    checker = Checker(out)
    check_abort(checker, toprefine.read_watch(out / "job_watch.txt"))
    checker.check_packet(1, 1)
    toprefine.check_refined(checker, 1, 1, INTERVAL_TO_MODEL, PLANT_LIMIT)
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
