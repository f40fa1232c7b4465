#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import benchtest  # noqa: E402
import toprefine  # noqa: E402
import toptest  # noqa: E402
from gen import setting_of, test_mode  # noqa: E402
from topcheck import SCALE_TO_PLANT, Checker  # noqa: E402

# Refined interval M' against the model's, in samples, as dop_scale holds its short packet
INTERVAL_TO_MODEL = 0.025


def main():
    out, seed = testscript.arguments()
    _, refine_win = setting_of(seed)

    # The model runs the pass, so a kept coarse record is expected only where the model keeps it.
    mode = test_mode(refine_win)
    mode.llr_gain = int((out / "gain.txt").read_text()) / 256
    setup = toptest.Setup(mode, [])
    problems = benchtest.reference(out, setup) + benchtest.decoded(setup)
    if benchtest.report(problems):
        return 1
    result = setup.results[0]
    print(f"model: pass {result.refine}, coarse {result.coarse_scale:+.7f}, "
          f"scale {result.scale:+.7f}")
    toptest.save_expected(setup, out, {"expected_jobs": 1})
    checker = Checker(out)
    checker.check_packet(0, 0)
    rows = toprefine.read_watch(out / "job_watch.txt")
    if result.refine == "ok":
        toprefine.check_refined(checker, 0, 0, INTERVAL_TO_MODEL, SCALE_TO_PLANT)
        toprefine.check_watch(checker, rows, 0)
    else:
        toprefine.check_watch(checker, rows, 0, no_peak=1)
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
