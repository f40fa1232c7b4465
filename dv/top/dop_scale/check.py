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

# Refined interval M' against the model's, in samples. Moving the model's coarse peaks by 0.2
# samples, the bias seen between the device's and the model's detectors, moved its refined
# interval by up to 0.015 samples in this mode, and the rest allows for the device's rounding.
INTERVAL_TO_MODEL = 0.025
# Refined scale against the plant. The short packet's interval is 488 samples, so 1e-4 is 0.05
# samples, twice the model's worst; the long packet is held to the requirements' 2e-5.
PLANT_LIMIT = {"short": 1e-4, "long": 2e-5}


def main():
    out = testscript.folder()
    variant, gain = (out / "variant.txt").read_text().split()
    mode = setting.test_mode(variant)
    mode.llr_gain = int(gain) / 256
    setup, problems = toprefine.reference_run(out, mode)
    for text in problems:
        print("FAIL scenario: " + text)
    if problems:
        return 1

    toptest.save_expected(setup, out, {"expected_jobs": 1})
    checker = Checker(out)
    checker.check_packet(0, 0)
    toprefine.check_refined(checker, 0, 0, INTERVAL_TO_MODEL, PLANT_LIMIT[variant])
    toprefine.check_watch(checker, toprefine.read_watch(out / "job_watch.txt"), 0)
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
