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
# peaks by up to 0.2 samples moved its refined interval by up to 0.021 samples in this mode.
INTERVAL_TO_MODEL = 0.025
PLANT_LIMIT = 1e-4


def real_clock_cycle(out):
    """Cycle from which the bench played the frames at the real bit clock."""
    for path in sorted(out.glob("sim_*.log")):
        for line in path.read_text().splitlines():
            if line.startswith("tb: real bit clock from frame"):
                return int(line.split()[-1])
    return None


def check_latency(checker, rows, out, seed):
    """Latency at the real bit clock. The bench plays the frames from shortly before the postamble
    on at the real rate, so the wait for the postamble span and the pass run at their real
    lengths and the completion is compared with the air time as measured."""
    cpl = toprefine.completion(checker, 0)
    active, refined = toprefine.first(rows, "active"), toprefine.first(rows, "refined")
    air = checker.meta["packet_fb"] / checker.meta["fb"] * checker.meta["core_hz"]
    switched = real_clock_cycle(out)
    if active is None:
        checker.fail("packet 0: the host did not see the job start")
        return
    if seed not in setting.REAL_CLOCK_SEEDS:
        total = cpl["done_cycle"] - cpl["post_cycle"]
        checker.rows.append(("packet 0", "latency", f"{total} cycles at the fast bit clock",
                             "not compared, the target is measured on the real-clock seed"))
        return
    if switched is None or switched > cpl["post_cycle"]:
        checker.fail(f"packet 0: the bit clock was not at its real rate before the postamble event "
                     f"(switch at {switched}, event at {cpl['post_cycle']})")
        return
    waiting = active["cycle"] - cpl["post_cycle"]
    total = cpl["done_cycle"] - cpl["post_cycle"]
    parts = f"{cpl['done_cycle'] - active['cycle']} in the pass and the blocks"
    if refined is not None:
        parts = (f"{refined['cycle'] - active['cycle']} in the pass, "
                 f"{cpl['done_cycle'] - refined['cycle']} in the blocks")
    checker.rows.append(("packet 0", "latency parts", f"{waiting} cycles to the start, {parts}",
                         f"{total} cycles at the real bit clock, {total / air:.2f} of the air time"))
    if total > air:
        checker.fail(f"packet 0: {total} cycles from the postamble to the completion at the real "
                     f"bit clock, air time {air:.0f}")


def main():
    out, seed = testscript.arguments()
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
    check_latency(checker, rows, out, seed)
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
