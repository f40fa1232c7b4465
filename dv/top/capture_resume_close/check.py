#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "status_errors"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import benchtest  # noqa: E402
import descriptor  # noqa: E402
import receiver  # noqa: E402
import setting  # noqa: E402
import topcapture  # noqa: E402
import toptest  # noqa: E402
from status_mode import check_interrupts, read_log  # noqa: E402
from topcapture import EDGE_MARGIN, FRAME_BYTES, check_times  # noqa: E402
from topcheck import Checker  # noqa: E402
from topscene import STATUS_CLAIMS_HELD, STATUS_JOB_ACTIVE, completion  # noqa: E402

STATUS_BOUNDARY = 5
RESUME_BOUND_CYCLES = 2_000     # from the resume to a CAPTURE_GAP completion
# Ring bursts whose AW comes this soon after the resume may still hold frames taken before the
# stop, so the lost frames are counted on later bursts.
SETTLE_CYCLES = 1_500


def read_rows(out):
    rows = {}
    for line in (out / "capture_resume.txt").read_text().splitlines():
        name, *fields = line.split()
        rows[name] = fields
    return rows


def model_packets(mode, setup):
    """Detector peaks of both packets on the bench's samples, with the decision frame, the
    claim end's position and the coarse values of packet 1, in device frames."""
    found = [d for d in receiver.detect(mode, setup.bb) if d.status == "ok"]
    second = found[1]
    coarse = receiver.doppler_scale(mode, second.t_pre, second.t_post)
    positions = setting.claim_end_positions(mode, second.t_pre, second.t_post)
    return {
        "decision": setting.decision_frame(mode, setup.bb, second) + topcapture.DEVICE_OFFSET,
        "position": max(positions) + topcapture.DEVICE_OFFSET,
        "coarse_scale": coarse,
        "coarse_times": {"t_pre": receiver.corrected_time(mode, second.t_pre, coarse),
                         "t_post": receiver.corrected_time(mode, second.t_post, coarse)},
        "first_position": max(setting.claim_end_positions(mode, found[0].t_pre, found[0].t_post))
        + topcapture.DEVICE_OFFSET,
    }


def scenario_problems(plan, model):
    problems = []
    claim_end = int(np.floor(model["position"]))
    print(f"model: packet 1 decided at frame {model['decision']} (planned {plan['decision']}), "
          f"claim end {claim_end} ({model['position']:.3f}), planned {plan['claim_end']}")
    if plan["case"] == "after_reads":
        if claim_end > plan["capture_end"]:
            problems.append(f"claim end {claim_end} on the bench's samples lies above the "
                            f"capture end {plan['capture_end']}")
    elif not 2 <= plan["stop_bb"] - model["decision"] <= 6:
        problems.append(f"the stop lies {plan['stop_bb'] - model['decision']} frames after the "
                        f"decision frame {model['decision']} on the bench's samples")
    return problems


def job_reads(out, seed):
    """First and last ring frame of each job's reads, by descriptor slot."""
    reads = {}
    text = (out / f"sim_{seed}.log").read_text()
    for addr, first, last in re.findall(r"job at ([0-9a-f]+) read frames (\d+) to (\d+)", text):
        slot = (int(addr, 16) - toptest.DESC_BASE) // descriptor.DESC_BYTES
        reads[slot] = (int(first), int(last))
    return reads


def check_read_end(checker, reads, slot, position, limit=None):
    """The job's last ring read against claim_end, one past it, and below a capture end."""
    tag = f"packet {slot}"
    if slot not in reads:
        checker.fail(f"{tag}: no ring reads found in the simulation log", f"packet{slot}.reads")
        return
    first, last = reads[slot]
    claim_end = int(np.floor(position))
    edge = min(position - claim_end, claim_end + 1 - position)
    checker.rows.append((tag, "ring reads", f"frames {first} to {last}",
                         f"model claim end {claim_end} ({position:.3f})"))
    if edge >= EDGE_MARGIN and last + 1 != claim_end:
        checker.fail(f"{tag}: last ring read {last}, the model's claim end is {claim_end}",
                     f"packet{slot}.read_end")
    if limit is not None and last >= limit:
        checker.fail(f"{tag}: the job read frame {last}, at or above the capture end {limit}",
                     f"packet{slot}.reads")


def lost_frames(out, mode, stop_cycle, resume_cycle):
    """ADC frames that the capture did not take across the stop: the step in ADC frames sent at
    each ring AW less 2R times the burst's first frame."""
    size = 1 << mode.ring_log2
    before, after = [], []
    wraps, last = 0, 0
    for line in (out / "ring_bursts.txt").read_text().splitlines():
        kind, *fields = line.split()
        if kind != "aw":
            continue
        cycle, sent = int(fields[0]), int(fields[1])
        slot = (int(fields[2], 16) - toptest.RING_BASE) // FRAME_BYTES
        if slot < last - size // 2:
            wraps += 1
        last = slot
        lag = sent - 2 * mode.cic_ratio * (slot + wraps * size)
        if cycle < stop_cycle:
            before.append(lag)
        elif cycle > resume_cycle + SETTLE_CYCLES:
            after.append(lag)
    if len(before) < 8 or len(after) < 3:
        return None, before, after
    return int(np.median(after) - np.median(before)), before, after


def check_capture(checker, plan, rows, mode, out):
    """The stop on its bit, the close while capture was off where planned, and the frames lost
    across the stop. Returns the block cycles of the stop and the resume."""
    stop_block, stop_cycle, stop_sent = (int(v) for v in rows["stop"][:3])
    position = float(rows["stop"][3])
    resume_block, resume_cycle, resume_sent = (int(v) for v in rows["resume"][:3])
    checker.rows.append(("capture", "CTRL 2", f"stimulus frame {stop_sent - 1} at bit "
                         f"{position:.2f}", f"block cycle {stop_block}"))
    checker.rows.append(("capture", "CTRL 3", f"{resume_block - stop_block} cycles after the stop",
                         f"{resume_sent - stop_sent} ADC frames ended in between"))
    on_bit = plan["stop_bit"] <= position < plan["stop_bit"] + 1
    if stop_sent - 1 != plan["stop_frame"] or not on_bit:
        checker.fail(f"the CTRL write completed at bit {position:.2f} of frame {stop_sent - 1}, "
                     f"planned bit {plan['stop_bit']} of frame {plan['stop_frame']}")
    if plan["case"] != "no_discard":
        if "boundary" not in rows:
            checker.fail("no BOUNDARY read logged")
        else:
            polls, first = int(rows["boundary"][3]), int(rows["boundary"][4], 16)
            checker.rows.append(("capture", "STATUS polls", f"{polls} until BOUNDARY",
                                 f"first STATUS {first:08x}"))
            open_at_stop = not (first >> STATUS_BOUNDARY) & 1
            if open_at_stop != (plan["case"] == "closing"):
                checker.fail(f"first STATUS {first:08x} after the stop, the case {plan['case']} "
                             f"wants packet 1 {'open' if plan['case'] == 'closing' else 'closed'}")
    elif resume_sent != stop_sent:
        checker.fail(f"the resume came {resume_sent - stop_sent} ADC frames after the stop, "
                     f"planned inside its frame")

    lost, before, after = lost_frames(out, mode, stop_cycle, resume_cycle)
    if lost is None:
        checker.fail(f"{len(before)} ring bursts before the stop and {len(after)} after the "
                     f"resume, too few to count the lost frames")
        return stop_block, resume_block
    spread = (max(before) - min(before), max(after) - min(after))
    ended = resume_sent - stop_sent
    checker.rows.append(("capture", "lost ADC frames", f"{lost}, from {len(before)} and "
                         f"{len(after)} ring bursts", f"{ended} ended while off, spreads "
                         f"{spread[0]} and {spread[1]}"))
    if plan["case"] == "no_discard" and lost != 0:
        checker.fail(f"{lost} ADC frames lost across a resume inside the frame", "lost_frames")
    if plan["case"] != "no_discard" and not (lost >= 1 and abs(lost - ended) <= 1):
        checker.fail(f"{lost} ADC frames lost while {ended} ended with capture off",
                     "lost_frames")
    return stop_block, resume_block


def check_capture_gap(checker, out, reads, model, resume_block):
    """Packet 1 CAPTURE_GAP soon after the resume, with no block, no output, no ring read and
    the coarse values."""
    latency = completion(checker, 1)["done_cycle"] - resume_block
    topcapture.check_gap_completion(checker, out, 1, model["coarse_scale"],
                                    f"{latency} cycles after the resume")
    if 1 in reads:
        checker.fail(f"packet 1: the job read ring frames {reads[1][0]} to {reads[1][1]}",
                     "packet1.reads")
    if not 0 < latency <= RESUME_BOUND_CYCLES:
        checker.fail(f"packet 1: completed {latency} cycles after the resume, bound "
                     f"{RESUME_BOUND_CYCLES}", "packet1.latency")
    check_times(checker, 1, model["coarse_times"])


def main():
    out, seed = testscript.arguments()
    plan = json.loads((out / "plan.json").read_text())
    mode = topcapture.test_mode(plan["refine_win"])
    mode.llr_gain = plan["llr_gain"] / 256

    setup = toptest.Setup(mode, [])
    problems = benchtest.reference(out, setup) + benchtest.decoded(setup)
    for i, result in enumerate(setup.results):
        if result.refine != "ok":
            problems.append(f"packet {i}: the model's pass ended {result.refine or 'skipped'}")
    model = None
    if not problems:
        model = model_packets(mode, setup)
        problems += scenario_problems(plan, model)
    if benchtest.report(problems):
        return 1

    toptest.save_expected(setup, out, {"expected_jobs": setting.PACKETS})
    checker = Checker(out)
    checker.rows.append(("plan", plan["case"], f"stop in baseband frame {plan['stop_bb']}, "
                         f"decision {model['decision']}, claim end "
                         f"{int(np.floor(model['position']))}", f"W_r {plan['refine_win']}"))
    cpls = [completion(checker, slot) for slot in range(setting.PACKETS)]
    if any(cpl["done_cycle"] == 0 for cpl in cpls):
        checker.fail("a descriptor has no completion written back")
        return checker.verdict()
    rows = read_rows(out)
    if not {"stop", "resume", "after"} <= set(rows):
        checker.fail(f"capture_resume.txt holds {sorted(rows)}, the stop was not played")
        return checker.verdict()
    stop_block, resume_block = check_capture(checker, plan, rows, mode, out)

    # packet 0 is done before the stop
    checker.rows.append(("packet 0", "done", f"{stop_block - cpls[0]['done_cycle']} cycles "
                         f"before the stop", ""))
    if cpls[0]["done_cycle"] >= stop_block:
        checker.fail(f"packet 0 completed at cycle {cpls[0]['done_cycle']}, after the stop at "
                     f"{stop_block}")
    reads = job_reads(out, seed)
    checker.check_packet(0, 0)
    check_times(checker, 0, {"t_pre": setup.results[0].job_t_pre,
                             "t_post": setup.results[0].job_t_post})
    check_read_end(checker, reads, 0, model["first_position"])

    # packet 1
    post = cpls[1]["post_cycle"]
    checker.rows.append(("packet 1", "postamble event", f"{post - stop_block} cycles after the "
                         f"stop", f"resume {resume_block - post} cycles after it"))
    if plan["case"] == "closing":
        if not stop_block < post:
            checker.fail(f"packet 1's postamble event at cycle {post}, before the stop at "
                         f"{stop_block}")
        if not setting.RESUME_WINDOW[0] <= resume_block - post <= setting.RESUME_WINDOW[1]:
            checker.fail(f"the resume came {resume_block - post} cycles after packet 1's "
                         f"postamble event, the case wants {setting.RESUME_WINDOW[0]} to "
                         f"{setting.RESUME_WINDOW[1]}")
        check_capture_gap(checker, out, reads, model, resume_block)
        wanted = ("JobDone", "JobError")
    else:
        if plan["case"] == "after_reads" and post >= stop_block:
            checker.fail(f"packet 1's postamble event at cycle {post}, after the stop")
        checker.rows.append(("packet 1", "completion", f"status {cpls[1]['status']}, "
                             f"{cpls[1]['done_cycle'] - resume_block} cycles after the resume",
                             f"{cpls[1]['llr_bytes']} LLR bytes"))
        checker.check_packet(1, 1)
        check_times(checker, 1, {"t_pre": setup.results[1].job_t_pre,
                                 "t_post": setup.results[1].job_t_post})
        check_read_end(checker, reads, 1, model["position"], plan["capture_end"])
        wanted = ("JobDone",)

    log = read_log(out / "irq.txt")
    no_peak = int(log["refine_no_peak"][0])
    checker.rows.append(("jobs", "REFINE_NO_PEAK", str(no_peak), "expected 0"))
    if no_peak != 0:
        checker.fail(f"REFINE_NO_PEAK {no_peak}, the model's pass found its peaks", "no_peak")
    unwanted = ("NoPost", "RingError", "Overrun", "QueueFull", "NoDesc", "CaptureGap")
    if plan["case"] != "closing":
        unwanted += ("JobError",)
    check_interrupts(checker, toptest.load_regs(), log, wanted, unwanted)
    status = int(log["status"][0], 16)
    if (status >> STATUS_CLAIMS_HELD) & 1 or (status >> STATUS_JOB_ACTIVE) & 1:
        checker.fail(f"a job or a claim is still held after the completions, STATUS {status:08x}")
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
