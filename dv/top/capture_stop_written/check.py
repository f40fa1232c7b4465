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
import stagetrace  # noqa: E402
import topcapture  # noqa: E402
import toptest  # noqa: E402
from status_mode import check_interrupts, read_log  # noqa: E402
from topcapture import BURST_FRAMES  # noqa: E402
from topcheck import Checker  # noqa: E402
from topscene import STATUS_CLAIMS_HELD, STATUS_JOB_ACTIVE, completion  # noqa: E402


def model_claim_end(mode, setup, plan):
    """Claim ends of both formulas from the model's coarse peaks on the bench's samples, in device
    frames, and the scenario problems: a position within EDGE_MARGIN of a frame edge, a claim end
    that differs from the plan's, or an exact claim end that is not the end of the job's reads."""
    found = [d for d in receiver.detect(mode, setup.bb) if d.status == "ok"]
    positions, end = setting.claim_ends(mode, found[0].t_pre, found[0].t_post)
    claim_ends = {formula: int(np.floor(v)) for formula, v in positions.items()}
    print(f"model: claim end {claim_ends['exact']} exact ({positions['exact']:.3f} before the "
          f"floor), {claim_ends['padded']} on the padded formula "
          f"({positions['padded']:.3f}), reads end at {end}, planned {plan['claim_end']}")
    problems = []
    if claim_ends["exact"] != end:
        problems.append(f"exact claim end {claim_ends['exact']}, the job's reads end at {end}")
    placed = plan["placed_on"]
    for formula in sorted({"exact", placed}):
        edge = min(positions[formula] - claim_ends[formula],
                   claim_ends[formula] + 1 - positions[formula])
        if edge < topcapture.EDGE_MARGIN:
            problems.append(f"{formula} claim end position {positions[formula]:.3f} within "
                            f"{topcapture.EDGE_MARGIN} of a frame edge")
        if claim_ends[formula] != plan["claim_end"][formula]:
            problems.append(f"{formula} claim end {claim_ends[formula]} on the bench's samples, "
                            f"the stop was planned for {plan['claim_end'][formula]}")
    if claim_ends[placed] % 8 != setting.RESIDUE[plan["case"]]:
        problems.append(f"{placed} claim end {claim_ends[placed]} is not placed as planned")
    coarse = receiver.doppler_scale(mode, found[0].t_pre, found[0].t_post)
    times = {"t_pre": receiver.corrected_time(mode, found[0].t_pre, coarse),
             "t_post": receiver.corrected_time(mode, found[0].t_post, coarse)}
    return claim_ends, times, coarse, problems


def read_frames(out, seed):
    """First and last ring frame of the job's reads, from the memory model's tag check."""
    found = re.findall(r"read frames (\d+) to (\d+)", (out / f"sim_{seed}.log").read_text())
    return tuple(int(v) for v in found[-1]) if found else None


def check_reads(checker, out, seed, limit, what, last=None):
    """The job read no frame at or above limit, and its last read is last when given."""
    frames = read_frames(out, seed)
    if frames is None:
        checker.fail("no job reads found in the simulation log", "reads")
        return
    expected = f"below {what} {limit}" + ("" if last is None else f", last {last}")
    checker.rows.append(("packet 0", "ring reads", f"frames {frames[0]} to {frames[1]}", expected))
    if frames[1] >= limit:
        checker.fail(f"packet 0: the job read frame {frames[1]}, at or above {what} {limit}",
                     "reads")
    elif last is not None and frames[1] != last:
        checker.fail(f"packet 0: the job's last read is frame {frames[1]}, expected {last}, one "
                     f"below the exact claim end", "last_read")


def read_stop(out):
    rows = {}
    for line in (out / "capture_stop.txt").read_text().splitlines():
        name, *fields = line.split()
        rows[name] = fields
    return rows


def ring_bursts(out):
    """Ring AWs as (cycle, first frame of the burst), in order."""
    bursts = []
    for line in (out / "ring_bursts.txt").read_text().splitlines():
        kind, *fields = line.split()
        if kind == "aw":
            offset = int(fields[2], 16) - toptest.RING_BASE
            bursts.append((int(fields[0]), offset // topcapture.FRAME_BYTES))
    return bursts


def check_stop(checker, out, plan, claim_ends):
    """The writes completed on the planned bit and cycle. After a stop COMMIT_PTR settles on the
    capture end and no burst from the capture end on is written, and after a resume COMMIT_PTR
    passes the padded claim end. Returns the stop's block cycle."""
    rows = read_stop(out)
    resume = plan["resume_cycles"]
    wanted = {"stop", "after", "settled"} | ({"resume"} if resume is not None else set())
    if not wanted <= set(rows):
        checker.fail(f"capture_stop.txt holds {sorted(rows)}, the stop was not played")
        return None
    block_cycle, cycle, frame = (int(v) for v in rows["stop"][:3])
    position = float(rows["stop"][3])
    after = int(rows["after"][2], 16)
    settled = int(rows["settled"][2], 16)
    checker.rows.append(("capture stop", "CTRL write", f"stimulus frame {frame} at bit "
                         f"{position:.2f}", f"block cycle {block_cycle}"))
    if frame != plan["stop_frame"] or not plan["stop_bit"] <= position < plan["stop_bit"] + 1:
        checker.fail(f"the CTRL write completed at bit {position:.2f} of frame {frame}, planned "
                     f"bit {plan['stop_bit']} of frame {plan['stop_frame']}")
    if resume is not None:
        return check_resume(checker, out, rows, plan, claim_ends, settled)

    end = plan["capture_end"]
    checker.rows.append(("capture stop", "COMMIT_PTR_LO", f"{after} after the write, {settled} "
                         f"{setting.SETTLE_CYCLES} cycles later", f"expected {end}"))
    if settled != end:
        checker.fail(f"COMMIT_PTR_LO settled at {settled} after the stop, expected the capture "
                     f"end {end}", "commit_ptr")

    # the last burst below the capture end, and nothing from it on
    bursts = ring_bursts(out)
    last = [c for c, first in bursts if first == end - BURST_FRAMES]
    beyond = sorted({first for _, first in bursts if first >= end})
    if beyond:
        checker.fail(f"ring bursts from frame {beyond[0]} written, at or past the capture end "
                     f"{end}", "held_burst")
    if not last:
        checker.fail(f"no ring burst of frames {end - BURST_FRAMES} to {end - 1}", "held_burst")
        return block_cycle
    lead = last[0] - cycle
    checker.rows.append(("capture stop", "last ring AW", f"{lead:+d} cycles from the stop",
                         f"frames {end - BURST_FRAMES} to {end - 1}"))

    # In the late frame case that burst leaves after the stop, so COMMIT_PTR is below claim_end
    # at the stop. In the other cases the burst left before it.
    if (lead > 0) != (plan["case"] == "late_frame"):
        checker.fail(f"scenario: the burst below the capture end left {lead:+d} cycles from the "
                     f"stop, which does not make the case {plan['case']}")
    return block_cycle


def check_resume(checker, out, rows, plan, claim_ends, settled):
    """The resume completed the planned cycles after the stop within the same ADC frame, while
    the frame that completes the burst below the padded claim end was still in the capture,
    and COMMIT_PTR then passed that claim end."""
    block_cycle = int(rows["stop"][0])
    resume_block, resume_cycle = (int(v) for v in rows["resume"][:2])
    position = float(rows["resume"][3])
    checker.rows.append(("capture resume", "CTRL write", f"{resume_block - block_cycle} cycles "
                         f"after the stop, bit {position:.2f}", f"planned {plan['resume_cycles']} "
                         f"cycles, below bit {topcapture.FRAME_BITS}"))
    if resume_block - block_cycle != plan["resume_cycles"] or position >= topcapture.FRAME_BITS:
        checker.fail(f"the resume completed {resume_block - block_cycle} cycles after the stop at "
                     f"bit {position:.2f}, planned {plan['resume_cycles']} cycles in the same "
                     f"frame")
    padded = claim_ends["padded"]
    checker.rows.append(("capture resume", "COMMIT_PTR_LO", f"{settled} {setting.SETTLE_CYCLES} "
                         f"cycles after the stop", f"at least {padded}"))
    if settled < padded:
        checker.fail(f"COMMIT_PTR_LO {settled} after the resume, below the padded claim end "
                     f"{padded}", "commit_ptr")
    last = [c for c, first in ring_bursts(out) if first == padded - BURST_FRAMES]
    if not last:
        checker.fail(f"no ring burst of frames {padded - BURST_FRAMES} to {padded - 1}",
                     "resume_burst")
        return block_cycle
    lead = last[0] - resume_cycle
    checker.rows.append(("capture resume", "ring AW", f"{lead:+d} cycles from the resume",
                         f"frames {padded - BURST_FRAMES} to {padded - 1}"))
    if lead <= 0:
        checker.fail(f"scenario: the burst below the padded claim end left {lead:+d} cycles "
                     f"from the resume, so no frame of it was in the capture at the resume")
    return block_cycle


def check_ring_window(checker, out, setup, claim_end):
    """Ring frames on both sides of the resume against the model's baseband, on a gain fitted
    below the write, so that a frame lost at the resume shows as the error of a shifted sample."""
    raw = descriptor.read_dump(out / "ring_window.hex")
    ring = stagetrace.samples(raw).reshape(-1, 8)
    first = claim_end - setting.RING_WINDOW
    model = setup.bb[first - topcapture.DEVICE_OFFSET:first - topcapture.DEVICE_OFFSET + len(ring)]
    below = slice(0, setting.RING_WINDOW // 2)
    gain = np.vdot(ring[below], model[below]) / np.vdot(ring[below], ring[below])
    power = np.mean(np.abs(model) ** 2)
    errors = np.mean(np.abs(gain * ring - model) ** 2, axis=1) / power
    worst = int(np.argmax(errors))
    checker.rows.append(("capture resume", "ring frames", f"{first} to {first + len(ring) - 1}, "
                         f"worst {errors[worst]:.1e} at {first + worst}",
                         f"limit {setting.RING_ERROR:.0e}"))
    if errors[worst] > setting.RING_ERROR:
        checker.fail(f"ring frame {first + worst} differs from the model's baseband by "
                     f"{errors[worst]:.1e} of the signal power", "ring_window")


def check_capture_gap(checker, out, stop_cycle, coarse_scale):
    """CAPTURE_GAP soon after the stop, with no block, no output and the coarse scale."""
    latency = completion(checker, 0)["done_cycle"] - stop_cycle
    topcapture.check_gap_completion(checker, out, 0, coarse_scale,
                                    f"{latency} cycles after the stop")
    if not 0 < latency <= setting.STOP_BOUND_CYCLES:
        checker.fail(f"packet 0: completed {latency} cycles after the stop, bound "
                     f"{setting.STOP_BOUND_CYCLES}", "packet0.stop_latency")


def main():
    out, seed = testscript.arguments()
    plan = json.loads((out / "plan.json").read_text())
    mode = topcapture.test_mode(plan["refine_win"])
    mode.llr_gain = plan["llr_gain"] / 256

    setup = toptest.Setup(mode, [])
    problems = benchtest.reference(out, setup) + benchtest.decoded(setup)
    if not problems and setup.results[0].refine != "ok":
        problems.append(f"the model's pass ended {setup.results[0].refine or 'skipped'}")
    claim_ends = None
    if not problems:
        claim_ends, coarse_times, coarse_scale, more = model_claim_end(mode, setup, plan)
        problems += more
    if benchtest.report(problems):
        return 1

    # expected outcome from the exact claim end and the planned stop
    end = None
    if plan["resume_cycles"] is None:
        end = setting.capture_end(setting.stop_index(mode, plan["stop_frame"]))
    outcome = setting.outcome(claim_ends["exact"], end)
    toptest.save_expected(setup, out, {"expected_jobs": setting.PACKETS})
    checker = Checker(out)
    checker.rows.append(("plan", plan["case"], f"claim end {claim_ends['exact']} exact, "
                         f"{claim_ends['padded']} on the padded formula, capture end {end}",
                         f"W_r {plan['refine_win']}, expected {outcome}"))
    if outcome != plan["outcome"] or end != plan["capture_end"]:
        checker.fail(f"scenario: capture end {end} and outcome {outcome}, planned "
                     f"{plan['capture_end']} and {plan['outcome']}")
    cpl = completion(checker, 0)
    if cpl["done_cycle"] == 0:
        checker.fail("packet 0: no completion written back")
        return checker.verdict()
    stop_cycle = check_stop(checker, out, plan, claim_ends)
    if plan["resume_cycles"] is not None:
        check_ring_window(checker, out, setup, claim_ends["padded"])

    log = read_log(out / "irq.txt")
    no_peak = int(log["refine_no_peak"][0])
    if outcome == "capture_gap":
        if stop_cycle is not None:
            check_capture_gap(checker, out, stop_cycle, coarse_scale)
        topcapture.check_times(checker, 0, coarse_times)
        check_reads(checker, out, seed, end, "the capture end")
        wanted = ("JobDone", "JobError")
    else:
        latency = cpl["done_cycle"] - stop_cycle if stop_cycle is not None else None
        checker.rows.append(("packet 0", "completion", f"status {cpl['status']} with "
                             f"{cpl['blocks']} blocks, {latency} cycles after the stop",
                             f"{cpl['llr_bytes']} LLR bytes"))
        checker.check_packet(0, 0)
        result = setup.results[0]
        topcapture.check_times(checker, 0, {"t_pre": result.job_t_pre,
                                            "t_post": result.job_t_post})
        check_reads(checker, out, seed, claim_ends["exact"], "the exact claim end",
                    claim_ends["exact"] - 1)
        wanted = ("JobDone",)
    checker.rows.append(("packet 0", "REFINE_NO_PEAK", str(no_peak), "expected 0"))
    if no_peak != 0:
        checker.fail(f"REFINE_NO_PEAK {no_peak}, the model's pass found its peaks", "no_peak")
    unwanted = ("NoPost", "RingError", "Overrun", "QueueFull")
    if outcome != "capture_gap":
        unwanted += ("JobError",)
    check_interrupts(checker, toptest.load_regs(), log, wanted, unwanted)
    status = int(log["status"][0], 16)
    if (status >> STATUS_CLAIMS_HELD) & 1 or (status >> STATUS_JOB_ACTIVE) & 1:
        checker.fail(f"a job or a claim is still held after the completion, STATUS {status:08x}")
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
