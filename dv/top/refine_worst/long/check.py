#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import setting  # noqa: E402
import toprefine  # noqa: E402
import toptest  # noqa: E402
from topcheck import Checker  # noqa: E402

# Limits of dop_scale and refine_latency. The 0.025 samples were derived in their modes and have
# not been measured again for references of 4,096.
INTERVAL_TO_MODEL = 0.025
PLANT_LIMIT = 1e-4


def check_latency(checker, rows):
    """The bench runs the real bit clock, so the cycles from the postamble event to the
    completion are the latency itself. Check_packet holds them to the air time, and this prints
    how they divide between the wait for the ring writer, the pass and the block."""
    cpl = toprefine.completion(checker, 0)
    active, refined = toprefine.first(rows, "active"), toprefine.first(rows, "refined")
    air = checker.meta["packet_fb"] / checker.meta["fb"] * checker.meta["core_hz"]
    measured = cpl["done_cycle"] - cpl["post_cycle"]
    print(f"latency: {measured} cycles from the postamble event to the completion, air time "
          f"{air:.0f} cycles, {measured / air:.2f} of it")
    if active is None:
        checker.fail("packet 0: the host did not see the job start")
        return
    waiting = active["cycle"] - cpl["post_cycle"]
    parts = f"{cpl['done_cycle'] - active['cycle']} in the pass and the block"
    if refined is not None:
        parts = (f"{refined['cycle'] - active['cycle']} in the pass, "
                 f"{cpl['done_cycle'] - refined['cycle']} in the block")
    print(f"latency parts: {waiting} cycles to the job's start, {parts}")
    checker.rows.append(("packet 0", "latency parts", f"{waiting} cycles to the start, {parts}",
                         f"{measured / air:.2f} of the air time"))


def main():
    out = testscript.folder()
    mode = setting.test_mode()
    mode.llr_gain = int((out / "gain.txt").read_text()) / 256
    setup, problems = toprefine.reference_run(out, mode)
    for text in problems:
        print("FAIL scenario: " + text)
    if problems:
        return 1

    toptest.save_expected(setup, out, {"expected_jobs": 1})
    checker = Checker(out)
    checker.check_packet(0, 0)
    toprefine.check_refined(checker, 0, 0, INTERVAL_TO_MODEL, PLANT_LIMIT)
    rows = toprefine.read_watch(out / "job_watch.txt")
    toprefine.check_watch(checker, rows, 0)
    check_latency(checker, rows)
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
