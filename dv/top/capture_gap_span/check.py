#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "status_errors"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import benchtest  # noqa: E402
import descriptor  # noqa: E402
import receiver  # noqa: E402
import scene  # noqa: E402
import setting  # noqa: E402
import topcapture  # noqa: E402
import toptest  # noqa: E402
from status_mode import check_interrupts, read_log  # noqa: E402
from topcapture import CORE_PERIOD_PS, FRAME_BITS, FRAME_BYTES, check_times  # noqa: E402
from topcheck import Checker  # noqa: E402
from topscene import STATUS_CLAIMS_HELD, STATUS_JOB_ACTIVE, TIME_MASK, completion  # noqa: E402


def model_peaks(mode, setup):
    """Detector peak times of every packet the model finds."""
    return [(d.t_pre, d.t_post) for d in receiver.detect(mode, setup.bb) if d.status == "ok"]


def job_reads(out, seed):
    """First and last ring frame of each job's reads by descriptor slot, from the memory model's
    tag check."""
    found = re.findall(r"job at ([0-9a-f]+) read frames (\d+) to (\d+)",
                       (out / f"sim_{seed}.log").read_text())
    return {(int(addr, 16) - toptest.DESC_BASE) // descriptor.DESC_BYTES: (int(low), int(high))
            for addr, low, high in found}


def ring_bursts(out):
    """Ring AWs as (cycle, ADC frames on the lines, first frame of the burst), in order."""
    bursts = []
    for line in (out / "ring_bursts.txt").read_text().splitlines():
        kind, *fields = line.split()
        if kind == "aw":
            offset = int(fields[2], 16) - toptest.RING_BASE
            bursts.append((int(fields[0]), int(fields[1]), offset // FRAME_BYTES))
    return bursts


def find_gap(checker, mode, bursts, frame_cycles):
    """The first ring burst whose AW came later than the frames on the lines allow, that is the
    burst that holds G. Returns its first frame, the ADC frames lost and the offset from the
    frame times to the AW times before the gap (the start of the stream plus the AW latency)."""
    per_burst = 2 * mode.cic_ratio * topcapture.BURST_FRAMES
    for i in range(1, len(bursts)):
        if bursts[i][2] != bursts[i - 1][2] + topcapture.BURST_FRAMES:
            checker.fail(f"ring burst of frame {bursts[i][2]} follows that of frame "
                         f"{bursts[i - 1][2]}", "ring_bursts")
            return None
        lost = bursts[i][1] - bursts[i - 1][1] - per_burst
        if lost >= 2:
            before = [cycle - 2 * mode.cic_ratio * (first + topcapture.BURST_FRAMES - 1)
                      * frame_cycles for cycle, _, first in bursts[:i]]
            return bursts[i][2], lost, sum(before) / len(before)
    checker.fail("no ring burst was held back by the TDM reset", "ring_bursts")
    return None


def check_gap(checker, mode, out, seed, plan):
    """The gap from the ring bursts: its burst, the frames lost, the window in which the core
    saw it in the block's cycles, and the bench's cycle of the block's cycle 0."""
    frame_cycles = FRAME_BITS * topcapture.BIT_PERIOD_PS / CORE_PERIOD_PS
    found = find_gap(checker, mode, ring_bursts(out), frame_cycles)
    if found is None:
        return None
    first, lost, offset = found
    allowed = (setting.RESET_HELD + 1, setting.RESET_HELD + 2)
    checker.rows.append(("gap", "held burst", f"frames {first} to "
                         f"{first + topcapture.BURST_FRAMES - 1}", f"planned G {plan['gap']}"))
    checker.rows.append(("gap", "ADC frames lost", str(lost), f"allowed {allowed}"))
    if first != plan["gap"] - plan["gap"] % topcapture.BURST_FRAMES:
        checker.fail(f"the ring burst of frame {first} was held, the gap was planned at frame "
                     f"{plan['gap']}", "gap_frame")
    if lost not in allowed:
        checker.fail(f"{lost} ADC frames lost to the TDM reset, allowed {allowed}", "lost_frames")

    # The reset falls on bit 32 of stimulus frame 2 R G - 1 and the core sees it two or three
    # edges later. The bench releases the core reset 21 to 25 cycles after start-up begins
    # (20 + seed mod 7 cycles), and the block counts from three cycles after that.
    seen = offset + (2 * mode.cic_ratio * plan["gap"] - 0.5) * frame_cycles + 3
    block = 20 + seed % 7 + 3
    return first, int(seen - setting.AW_LATENCY) - block - 6, int(seen) - block, block + 3


def check_reads(checker, reads, slot, limit, what):
    """The job read no frame at or above limit."""
    tag = f"packet {slot}"
    if slot not in reads:
        checker.fail(f"{tag}: no ring reads of the job in the simulation log", "reads")
        return
    low, high = reads[slot]
    checker.rows.append((tag, "ring reads", f"frames {low} to {high}", f"below {what} {limit}"))
    if high >= limit:
        checker.fail(f"{tag}: the job read frame {high}, at or above {what} {limit}", "reads")


def check_placement(checker, mode, slot, places, gap):
    """The packet closed before the gap and the job's claim reaches past the held burst."""
    cpl = completion(checker, slot)
    tag = f"packet {slot}"
    held, seen_low, seen_high, _ = gap
    ratio = cpl["ratio"] / 2 ** 32
    t_pre = (cpl["t_pre"] & TIME_MASK) / 256
    t_post = (cpl["t_post"] & TIME_MASK) / 256
    device_end = setting.claim_end(mode, t_pre, t_post, ratio)
    checker.rows.append((tag, "claim_end", f"{device_end} from the completion's values",
                         f"model {places['claim_end']}, held burst from {held}"))
    if device_end - 1 < held + topcapture.BURST_FRAMES:
        checker.fail(f"scenario: the job's last frame {device_end - 1} is not past the held "
                     f"burst from frame {held}")
    ahead = seen_low - cpl["post_cycle"]
    checker.rows.append((tag, "postamble event", f"at least {ahead} cycles before the gap",
                         f"gap seen in cycles {seen_low} to {seen_high}"))
    if ahead <= setting.CLOSE_CYCLES:
        checker.fail(f"scenario: the postamble event at cycle {cpl['post_cycle']} is not "
                     f"{setting.CLOSE_CYCLES} cycles before the gap, seen from cycle {seen_low}")


def check_capture_gap(checker, out, slot, coarse_scale, since, what):
    """CAPTURE_GAP after the cycle since and within the bound from it, with no block, no output
    and the coarse scale. since is the earliest and the latest cycle it can be."""
    done = completion(checker, slot)["done_cycle"]
    tag = f"packet {slot}"
    earliest = done - since[0]
    latency = done - since[1]
    after = f"{latency} to {earliest}" if earliest != latency else str(latency)
    topcapture.check_gap_completion(checker, out, slot, coarse_scale,
                                    f"{after} cycles after {what}")
    if earliest <= 0 or latency > setting.STOP_BOUND_CYCLES:
        checker.fail(f"{tag}: completed {after} cycles after {what}, bound "
                     f"{setting.STOP_BOUND_CYCLES}", f"packet{slot}.gap_latency")


def check_decoded(checker, setup, slot):
    checker.check_packet(slot, slot)
    result = setup.results[slot]
    check_times(checker, slot, {"t_pre": result.job_t_pre, "t_post": result.job_t_post})


def main():
    out, seed = testscript.arguments()
    plan = json.loads((out / "plan.json").read_text())
    case, packets = plan["case"], plan["packets"]
    last = packets - 1
    mode = topcapture.test_mode(plan["refine_win"])
    mode.llr_gain = plan["llr_gain"] / 256

    # the scenario on the bench's own samples
    setup = toptest.Setup(mode, [])
    problems = benchtest.reference(out, setup) + benchtest.decoded(setup)
    decoded = [] if case == "crossing" else [0]
    peaks = []
    if not problems:
        problems += [f"packet {i}: the model's pass ended {setup.results[i].refine or 'skipped'}"
                     for i in decoded if setup.results[i].refine != "ok"]
        peaks = model_peaks(mode, setup)
        if len(peaks) != packets:
            problems.append(f"the model's detector finds {len(peaks)} packets of {packets}")
    if not problems:
        t_pre_raw, t_post_raw = peaks[last]
        places = setting.plan(mode, t_pre_raw, t_post_raw, case)
        print(f"model: packet {last} closed by frame {places['closed']}, claim end "
              f"{places['claim_end']}, gap planned at frame {plan['gap']}, allowed from "
              f"{places['low']} to {places['high']}")
        places["gap"] = plan["gap"]
        problems += setting.placement_problems(places)
        planned = setting.reset_frame(mode, plan["gap"])
        if int(scene.read(out / "scene.txt")["tdm_reset"]) != planned:
            problems.append("scene.txt does not place the reset on the planned frame")
    if benchtest.report(problems):
        return 1

    toptest.save_expected(setup, out, {"expected_jobs": packets})
    checker = Checker(out)
    checker.rows.append(("plan", case, f"packet {last} claim end {places['claim_end']}, gap at "
                         f"frame {plan['gap']}", f"W_r {plan['refine_win']}"))
    for slot in range(packets):
        if completion(checker, slot)["done_cycle"] == 0:
            checker.fail(f"packet {slot}: no completion written back")
            return checker.verdict()
    gap = check_gap(checker, mode, out, seed, plan)
    held = gap[0] if gap else plan["gap"] - plan["gap"] % topcapture.BURST_FRAMES
    reads = job_reads(out, seed)
    coarse = receiver.doppler_scale(mode, t_pre_raw, t_post_raw)
    coarse_times = {"t_pre": receiver.corrected_time(mode, t_pre_raw, coarse),
                    "t_post": receiver.corrected_time(mode, t_post_raw, coarse)}
    log = read_log(out / "irq.txt")
    unwanted = ("NoPost", "RingError", "Overrun", "QueueFull")

    if case == "after":
        if held < places["claim_end"] + topcapture.BURST_FRAMES:
            checker.fail(f"scenario: the held burst from frame {held} is less than a burst past "
                         f"claim_end {places['claim_end']}")
        check_decoded(checker, setup, 0)
        check_reads(checker, reads, 0, held, "the held burst from")
        checker.rows.append(("packet 0", "claim_end", f"{places['claim_end']} from the model's "
                             f"coarse peaks", f"held burst from {held}"))
        wanted = ("JobDone", "CaptureGap")
        unwanted += ("JobError",)
    else:
        since = None
        if gap is not None:
            check_placement(checker, mode, last, places, gap)
        if case == "crossing":
            check_reads(checker, reads, 0, held, "the held burst from")
            if gap is not None:
                since = gap[1:3]
                first_read = int(log["ring_read_first"][0]) - gap[3]
                checker.rows.append(("packet 0", "first ring read", f"cycle {first_read}",
                                     "in the pass at the gap" if first_read < gap[1]
                                     else "not before the gap"))
            what = "the gap"
        else:
            # the first job runs across the gap, so the second is queued at it
            check_decoded(checker, setup, 0)
            check_reads(checker, reads, 0, held, "the held burst from")
            done = completion(checker, 0)["done_cycle"]
            since = (done, done)
            what = "packet 0's completion"
            if gap is not None:
                checker.rows.append(("packet 0", "completion", f"{done - gap[2]} cycles after "
                                     f"the gap", f"packet {last} queued until then"))
                if done <= gap[2]:
                    checker.fail(f"scenario: packet 0 completed at cycle {done}, before the gap, "
                                 f"so packet {last} was not queued at the gap")
            if last in reads:
                checker.fail(f"packet {last}: the queued job read frames {reads[last][0]} to "
                             f"{reads[last][1]}", "reads")
        if since is not None:
            check_capture_gap(checker, out, last, coarse, since, what)
        check_times(checker, last, coarse_times)
        wanted = ("JobDone", "JobError", "CaptureGap")

    no_peak = int(log["refine_no_peak"][0])
    checker.rows.append(("jobs", "REFINE_NO_PEAK", str(no_peak), "expected 0"))
    if no_peak != 0:
        checker.fail(f"REFINE_NO_PEAK {no_peak}, no pass that runs misses its peaks", "no_peak")
    check_interrupts(checker, toptest.load_regs(), log, wanted, unwanted)
    status = int(log["status"][0], 16)
    if (status >> STATUS_CLAIMS_HELD) & 1 or (status >> STATUS_JOB_ACTIVE) & 1:
        checker.fail(f"a job or a claim is still held after the completion, STATUS {status:08x}")
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
