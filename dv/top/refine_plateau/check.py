#!/usr/bin/env python3
import functools
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import receiver  # noqa: E402
import refine  # noqa: E402
import setting  # noqa: E402
import toprefine  # noqa: E402
import toptest  # noqa: E402
from topcheck import SCALE_TO_PLANT, Checker  # noqa: E402

# Refined interval M' against the model's, in samples, as dop_scale holds its short packet. The
# scale is then within 1.8e-5 of the model's at L_nom 1,410.
INTERVAL_TO_MODEL = 0.025


def unfloored_pass(mode, bb):
    """The model's pass without the alignment floor, printed to show what the plateaus do."""
    found = [d for d in receiver.detect(mode, bb) if d.status == "ok"]
    if not found:
        return
    original = refine.refine_profile
    refine.refine_profile = functools.partial(original, floor=0.0)
    try:
        times = refine.sequencer_pass(mode, bb, found[0].t_pre, found[0].t_post, mode.hydro_mask)
    finally:
        refine.refine_profile = original
    align = times.job.result.align if times.job else None
    print(f"model without the floor: {times.status}, scale {times.scale:+.6f}, alignment {align}")


def main():
    out = testscript.folder()
    mode = setting.test_mode()
    mode.llr_gain = int((out / "gain.txt").read_text()) / 256
    setup, problems = toprefine.reference_run(out, mode)
    if not problems and abs(setup.results[0].scale - setting.SCALE) > SCALE_TO_PLANT:
        problems.append(f"the model's refined scale {setup.results[0].scale:+.6f} is off the plant")
    for text in problems:
        print("FAIL scenario: " + text)
    if problems:
        return 1
    unfloored_pass(mode, setup.bb)

    toptest.save_expected(setup, out, {"expected_jobs": 1})
    checker = Checker(out)
    checker.check_packet(0, 0)
    toprefine.check_refined(checker, 0, 0, INTERVAL_TO_MODEL, SCALE_TO_PLANT)
    toprefine.check_watch(checker, toprefine.read_watch(out / "job_watch.txt"), 0)
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
