#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import receiver  # noqa: E402
import refine  # noqa: E402
import scene  # noqa: E402
import setting  # noqa: E402
import toptest  # noqa: E402
import topscene  # noqa: E402
from topcheck import Checker  # noqa: E402

# Device against the model's refined scale. One 1/256-sample step of one refined peak moves the
# scale by 1.05e-6 at L_nom 3,712, and the spans of the device and the model differ by the DDC
# and resampler arithmetic, so a few steps are allowed.
SCALE_TO_REFINED = 5e-6
SCALE_TARGET = 2e-5
# half an ADC frame at R 1, in samples
TIME_SPREAD = 0.25


def model_pass(mode, bb):
    """The model's pass again, for its lags and alignment, which the packet result omits."""
    found = [d for d in receiver.detect(mode, bb) if d.status == "ok"]
    times = refine.sequencer_pass(mode, bb, found[0].t_pre, found[0].t_post, mode.hydro_mask)
    chosen = times.job.result
    print(f"model: coarse scale {times.coarse_scale:+.6f}, refined {times.scale:+.7f}, "
          f"alignment {chosen.align}, lags {chosen.lag_pre} and {chosen.lag_post}, "
          f"fine {chosen.fine_pre}/256 and {chosen.fine_post}/256")
    return times


def main():
    out = testscript.folder()
    mode = setting.test_mode()
    setup, same_length = topscene.reference_run(out, mode, scene.read(out / "scene.txt"))
    plant_scale = setup.plants[0].paths[0].scale

    problems = [] if same_length else ["noisy and noise-free captures differ in length"]
    statuses = [(r.status, r.refine) for r in setup.results]
    print(f"model: {len(statuses)} packets, {statuses}")
    if statuses != [("ok", "ok")]:
        problems.append(f"model packets {statuses}, expected one refined packet")
    else:
        problems += topscene.model_quality(setup.results[0], setup.scene.packets[0].bits)
    for text in problems:
        print("FAIL scenario: " + text)
    if problems:
        return 1
    times = model_pass(mode, setup.bb)
    model_scale = setup.results[0].scale

    toptest.save_expected(setup, out, {"expected_jobs": 1})
    checker = Checker(out)
    if not topscene.check_written_back(checker, [0]):
        return checker.verdict()
    checker.check_packet(0, 0)

    # one path at both ends
    scale = topscene.completion(checker, 0)["ratio"] / 2 ** 32 - 1
    checker.rows.append(("packet 0", "refined scale",
                         f"device {scale:+.7f} model {model_scale:+.7f} plant {plant_scale:+.7f}",
                         f"coarse {times.coarse_scale:+.6f}"))
    if abs(scale - model_scale) > SCALE_TO_REFINED:
        checker.fail(f"packet 0: scale {scale:+.7f} is {scale - model_scale:+.2e} from the model's "
                     f"refined scale, limit {SCALE_TO_REFINED}")
    if abs(model_scale - plant_scale) <= SCALE_TARGET:
        if abs(scale - plant_scale) > SCALE_TARGET:
            checker.fail(f"packet 0: scale {scale:+.7f} is {scale - plant_scale:+.2e} from the "
                         f"plant, limit {SCALE_TARGET}")
    else:
        print(f"model's refined scale is {model_scale - plant_scale:+.2e} from the plant, "
              f"so the device is not held to the plant")
    r = setup.results[0]
    topscene.check_time_offsets(checker, [("packet 0 t_pre", 0, "t_pre", r.job_t_pre),
                                          ("packet 0 t_post", 0, "t_post", r.job_t_post)],
                                TIME_SPREAD)
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
