#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import benchtest  # noqa: E402
import receiver  # noqa: E402
import refine  # noqa: E402
import setting  # noqa: E402
import toprefine  # noqa: E402
import topscene  # noqa: E402
import toptest  # noqa: E402
from topcheck import Checker  # noqa: E402

# Refined interval of packet 1 against the model's, in samples, as in the other tests of the pass
INTERVAL_TO_MODEL = 0.025
PLANT_LIMIT = 1e-4
# half an ADC frame at R 2, in samples
TIME_SPREAD = 0.125
EXPECTED_PASS = ["no_peak", "ok"]


def model_span_room(setup):
    """Room of the preamble spans above frame 0 from the model's own peaks, and the problems they
    make for the scenario when one lies near frame 0 or on the wrong side of it."""
    mode = setup.mode
    found = [d for d in receiver.detect(mode, setup.bb) if d.status == "ok"]
    starts = [refine.span_room(mode, receiver.corrected_time(
        mode, d.t_pre, receiver.doppler_scale(mode, d.t_pre, d.t_post))) for d in found]
    print(f"model: preamble peaks {[round(d.t_pre, 3) for d in found]}, span room {starts}")
    problems = []
    if len(starts) != setting.PACKETS:
        return found, [f"the model found {len(starts)} packets"]
    if not starts[0] < -setting.CLAIM_CLEARANCE < setting.CLAIM_CLEARANCE < starts[1]:
        problems.append(f"span room {starts} not clear of frame 0 by {setting.CLAIM_CLEARANCE}")
    return found, problems


def without_rule(setup, detection):
    """The model's pass on packet 0 as it would run without the rule, reading zeros ahead of
    frame 0. It is only reported, to show how far the kept coarse scale is from it."""
    mode = setup.mode
    times = refine.sequencer_pass(mode, setup.bb, detection.t_pre, detection.t_post,
                                  mode.hydro_mask, start_rule=False)
    return times.status, times.scale


def check_first_job(checker, rows):
    """Job 0 seen from the host: it ended, kept its coarse ratio and counted one skipped pass."""
    toprefine.check_watch(checker, rows, 0, no_peak=1)
    last = toprefine.first(rows, "ended") or toprefine.first(rows, "refined")
    if last is None:
        return
    if (last["status"] >> topscene.STATUS_JOB_ACTIVE) & 1:
        checker.fail(f"packet 0: the job was still active at cycle {last['cycle']}, "
                     f"JOB_STATUS {last['job']:08x}")
    if toprefine.first(rows, "refined") is not None:
        checker.fail("packet 0: JOB_RATIO changed during the job, so the pass ran")


def check_pass_time(checker):
    """Both jobs wait for the same postamble span and run the same blocks, so only the pass can
    make packet 1's job take longer than packet 0's."""
    latency = [toprefine.completion(checker, slot)["done_cycle"]
               - toprefine.completion(checker, slot)["post_cycle"] for slot in (0, 1)]
    checker.rows.append(("packet 1", "pass time", f"{latency[1] - latency[0]} cycles more than "
                         "packet 0 from the postamble to the completion", f"{latency}"))
    if latency[1] <= latency[0]:
        checker.fail(f"packet 1: {latency[1]} cycles from the postamble to the completion, "
                     f"no more than packet 0's {latency[0]} without the pass")


def main():
    out = testscript.folder()
    mode = setting.test_mode()
    setup = toptest.Setup(mode, [])
    problems = benchtest.reference(out, setup)
    problems += benchtest.decoded(setup)
    if not problems:
        found, more = model_span_room(setup)
        problems += more
        passes = [r.refine for r in setup.results]
        if passes != EXPECTED_PASS:
            problems.append(f"model passes {passes}, expected {EXPECTED_PASS}")
        expected_count = int((out / "final.txt").read_text().split()[2], 16)
        if expected_count != passes.count("no_peak"):
            problems.append(f"final.txt expects REFINE_NO_PEAK {expected_count}, the model "
                            f"counts {passes.count('no_peak')}")
    if benchtest.report(problems):
        return 1

    for i, r in enumerate(setup.results):
        print(f"packet {i}: model pass {r.refine}, coarse {r.coarse_scale:+.7f}, "
              f"kept {r.scale:+.7f}")
    status, unruled = without_rule(setup, found[0])
    coarse0 = setup.results[0].coarse_scale
    print(f"packet 0: without the rule the model's pass gives {status} at {unruled:+.7f}, "
          f"{(unruled - coarse0) * mode.l_nom:+.4f} samples of interval from the coarse one")

    toptest.save_expected(setup, out, {"expected_jobs": setting.PACKETS})
    checker = Checker(out)
    if not topscene.check_written_back(checker, [0, 1]):
        return checker.verdict()
    for packet in range(setting.PACKETS):
        checker.check_packet(packet, packet)

    # packet 0 coarse, packet 1 refined
    check_first_job(checker, toprefine.read_watch(out / "job_watch.txt"))
    toprefine.check_refined(checker, 1, 1, INTERVAL_TO_MODEL, PLANT_LIMIT)
    check_pass_time(checker)
    r1 = setup.results[1]
    checker.rows.append(("packet 1", "pass in the model",
                         f"refined minus coarse {(r1.scale - r1.coarse_scale) * mode.l_nom:+.4f} "
                         f"samples of interval", f"limit {INTERVAL_TO_MODEL}"))
    offsets = []
    for packet, r in enumerate(setup.results):
        offsets += [(f"packet {packet} t_pre", packet, "t_pre", r.job_t_pre),
                    (f"packet {packet} t_post", packet, "t_post", r.job_t_post)]
    topscene.check_time_offsets(checker, offsets, TIME_SPREAD)
    topscene.check_irq(checker, topscene.read_irq(out)["irq_causes"],
                       {topscene.IRQ_JOB_DONE: True, topscene.IRQ_JOB_ERROR: False,
                        topscene.IRQ_NO_POST: False})
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
