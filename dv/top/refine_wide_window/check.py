#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import benchtest  # noqa: E402
import descriptor  # noqa: E402
import mode as modes  # noqa: E402
import toprefine  # noqa: E402
import toptest  # noqa: E402
from gen import setting_of, test_mode  # noqa: E402
from topcheck import SCALE_TO_MODEL, SCALE_TO_PLANT, Checker  # noqa: E402

# The REFINE commit rule allows a coarse peak error of REFINE_COARSE_ERROR samples at each end,
# so a refined interval may move that far from the coarse one at both ends and no further.
PEAK_MOVE = 2 * modes.REFINE_COARSE_ERROR


def check_scale(checker, rows, plant_scale, model_coarse):
    """The job keeps its coarse ratio with one REFINE_NO_PEAK count, or its refined scale lies
    within the coarse error of the coarse scale and near the plant. Returns whether the pass was
    kept."""
    tag = "packet 0"
    active, refined = toprefine.first(rows, "active"), toprefine.first(rows, "refined")
    last = refined or toprefine.first(rows, "ended")
    if active is None or last is None:
        checker.fail(f"{tag}: the host saw no start or end of the job")
        return False
    cpl = toprefine.completion(checker, 0)
    coarse = active["ratio"] / 2 ** 32 - 1
    final = cpl["ratio"] / 2 ** 32 - 1
    limit = PEAK_MOVE / checker.mode.l_nom
    checker.rows.append((tag, "coarse", f"{coarse:+.7f}", f"model {model_coarse:+.7f}, "
                         f"plant {plant_scale:+.7f}"))
    checker.rows.append((tag, "final", f"{final:+.7f}", f"REFINE_NO_PEAK {last['no_peak']}, "
                         f"{final - coarse:+.2e} from the coarse scale, limit {limit:.2e}"))
    if abs(coarse - model_coarse) > SCALE_TO_MODEL:
        checker.fail(f"{tag}: coarse scale {coarse:+.7f} is {coarse - model_coarse:+.2e} from "
                     f"the model's")
    if cpl["status"] != 0 or cpl["blocks"] != checker.mode.nblk:
        checker.fail(f"{tag}: completion status {cpl['status']} with {cpl['blocks']} blocks")
    if last["no_peak"] not in (0, 1):
        checker.fail(f"{tag}: REFINE_NO_PEAK {last['no_peak']} after one job")
    if last["no_peak"] == 1:
        if cpl["ratio"] != active["ratio"]:
            checker.fail(f"{tag}: REFINE_NO_PEAK counted but the ratio moved from "
                         f"{coarse:+.7f} to {final:+.7f}")
        return False
    if abs(final - coarse) > limit:
        checker.fail(f"{tag}: refined scale {final:+.7f} is {final - coarse:+.2e} from the "
                     f"coarse {coarse:+.7f}, beyond the coarse error {limit:.2e}")
    if abs(final - plant_scale) > SCALE_TO_PLANT:
        checker.fail(f"{tag}: refined scale {final:+.7f} is {final - plant_scale:+.2e} from the "
                     f"plant, limit {SCALE_TO_PLANT:.1e}")
    return True


def check_bits(checker, sent):
    """Hard decisions of the device's LLRs against the transmitted bits."""
    got = descriptor.llr_bytes_to_int(descriptor.read_dump(checker.build / "llr_0.hex"), len(sent))
    errors = int(np.sum((got < 0).astype(int) != sent))
    checker.rows.append(("packet 0", "bits", f"{errors} of {len(sent)} wrong",
                         f"limit {benchtest.MODEL_BIT_ERRORS * len(sent):.0f}"))
    if errors > benchtest.MODEL_BIT_ERRORS * len(sent):
        checker.fail(f"packet 0: {errors} of {len(sent)} bits wrong in the device's LLRs")


def main():
    out, seed = testscript.arguments()
    _, refine_win = setting_of(seed)

    # The model runs with the pass off. Its coarse job is the expected outcome of a kept pass.
    mode = test_mode(refine_win)
    mode.refine_enable = False
    mode.llr_gain = int((out / "gain.txt").read_text()) / 256
    setup = toptest.Setup(mode, [])
    problems = benchtest.reference(out, setup) + benchtest.decoded(setup)
    if benchtest.report(problems):
        return 1
    toptest.save_expected(setup, out, {"expected_jobs": 1})
    checker = Checker(out)

    plant_scale = setup.plants[0].paths[0].scale
    rows = toprefine.read_watch(out / "job_watch.txt")
    if check_scale(checker, rows, plant_scale, setup.results[0].scale):
        check_bits(checker, setup.scene.packets[0].bits)
    else:
        checker.check_packet(0, 0)
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
