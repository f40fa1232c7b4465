#!/usr/bin/env python3
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE.parent / "status_errors"))
sys.path.insert(0, str(HERE))

import descriptor  # noqa: E402
import scene  # noqa: E402
import status_mode  # noqa: E402
from status_mode import check_interrupts, irq_bit, load_reference_run, read_log  # noqa: E402
import toptest  # noqa: E402
from gen import PACKETS, RING_LOG2, SLOTS  # noqa: E402
from topcheck import Checker  # noqa: E402

STATUS_OVERRUN = 2
OVERRUN_PACKET = 3
BURST_FRAMES = 8
FRAME_BYTES = 32


def ring_frames_lost(build, ring_log2, cic_ratio, until):
    """Frames lost by the ring writer before cycle until, from its bursts on AXI alone.

    A burst names only its ring slot, so the bursts skipped between two written ones are the
    difference of their slots, plus the whole rings that the ADC frames between them span. The
    first burst of the run is burst 0. A burst answered with an error is lost as well."""
    ring_bursts = (1 << ring_log2) // BURST_FRAMES
    adc_frames_per_burst = BURST_FRAMES * 2 * cic_ratio
    written = []
    errors = 0
    for line in (build / "ring_bursts.txt").read_text().splitlines():
        kind, cycle, *fields = line.split()
        if int(cycle) >= until:
            continue
        if kind == "aw":
            written.append((int(fields[0]), int(fields[1], 16)))
        elif kind == "b":
            errors += int(fields[0]) != 0
        else:
            raise RuntimeError(f"ring_bursts.txt: unknown line {line!r}")
    if not written:
        raise RuntimeError("ring_bursts.txt holds no ring burst")
    lost = 0
    index = None
    last_adc = 0
    for adc, addr in written:
        offset = addr - toptest.RING_BASE
        if offset % (BURST_FRAMES * FRAME_BYTES) or not 0 <= offset < FRAME_BYTES << ring_log2:
            raise RuntimeError(f"ring burst at {addr:#x} is off the burst grid of the ring")
        slot = offset // (BURST_FRAMES * FRAME_BYTES)
        if index is None:
            step = slot + 1
        else:
            step = (slot - index) % ring_bursts or ring_bursts
            rings = round(((adc - last_adc) / adc_frames_per_burst - step) / ring_bursts)
            step += max(rings, 0) * ring_bursts
        lost += step - 1
        index = slot if index is None else index + step
        last_adc = adc
    return BURST_FRAMES * (lost + errors), len(written), errors


def check_drop_counters(checker, build, ring_log2, cic_ratio, packets_lost):
    """DROP_FRAMES against the frames missing from the ring writer's bursts, DROP_PACKETS
    against the packets that the scene sends and that get no job."""
    read_cycle, frames, packets = (int(v) for v in read_log(build / "irq.txt")["drop_counts"])
    lost, bursts, errors = ring_frames_lost(build, ring_log2, cic_ratio, read_cycle)
    checker.rows.append(("drop counters", "DROP_FRAMES", str(frames),
                         f"{lost} lost in {bursts} ring bursts written, {errors} with an error"))
    checker.rows.append(("drop counters", "DROP_PACKETS", str(packets),
                         f"{packets_lost} planned"))
    if frames != lost:
        checker.fail(f"DROP_FRAMES {frames}, but {lost} frames never reached the ring")
    if packets != packets_lost:
        checker.fail(f"DROP_PACKETS {packets}, the scene drops {packets_lost} packets")
    return lost


def check_before_posting(checker, regs, build):
    """Registers and interrupt causes logged just before the descriptors were posted."""
    reads = {}
    causes = None
    for line in (build / "events.txt").read_text().splitlines():
        kind, *_, seen, value = line.split()
        if kind == "read":
            reads[len(reads)] = int(value, 16)
            causes = int(seen, 16)
    if len(reads) != 3 or causes is None:
        checker.fail(f"{len(reads)} register reads logged before posting, 3 planned")
        return
    status, head, job = reads[0], reads[1], reads[2]
    checker.rows.append(("before posting", "STATUS", f"{status:08x}",
                         f"DESC_HEAD {head:08x}, JOB_STATUS {job:08x}, causes {causes:08x}"))
    if regs.get("Status", "JobActive", status):
        checker.fail(f"STATUS {status:08x}: a job runs without a descriptor")
    if not regs.get("Status", "ClaimsHeld", status):
        checker.fail(f"STATUS {status:08x}: no claim held while four jobs wait")
    if regs.get("DescHead", "Index", head) != 0:
        checker.fail(f"DESC_HEAD {head:08x} moved before any descriptor was posted")
    for name in ("NoDesc", "QueueFull", "Overrun"):
        if not causes & irq_bit(regs, name):
            checker.fail(f"interrupt cause {name} not seen before posting, causes {causes:08x}")
    if causes & irq_bit(regs, "JobDone"):
        checker.fail(f"a job completed before any descriptor was posted, causes {causes:08x}")


def main():
    out = Path(sys.argv[1])
    setting = scene.read(out / "scene.txt")
    mode = status_mode.test_mode(ring_log2=RING_LOG2)
    setup, frames, clean_frames = load_reference_run()(out, mode, setting)
    statuses = [r.status for r in setup.results]
    if frames != clean_frames or statuses != ["ok"] * PACKETS:
        print(f"FAIL scenario: model statuses {statuses}, {frames} and {clean_frames} frames")
        return 1
    toptest.save_expected(setup, out, {"expected_jobs": len(SLOTS)})
    checker = Checker(out)
    regs = toptest.load_regs()

    # queued jobs, the overrun job, and the packet after the dropped one
    for packet, slot in SLOTS.items():
        if packet == OVERRUN_PACKET:
            checker.check_status(slot, STATUS_OVERRUN, f"packet {packet} (ring overrun)")
            cpl = descriptor.unpack_completion(descriptor.read_dump(out / f"desc_{slot}.hex"))
            checker.rows.append((f"packet {packet}", "overrun job",
                                 f"{cpl['blocks']} blocks, {cpl['llr_bytes']} LLR bytes", ""))
            if cpl["blocks"] != 0 or cpl["llr_bytes"] != 0:
                checker.fail(f"packet {packet}: an OVERRUN job processed {cpl['blocks']} blocks")
        else:
            checker.check_packet(packet, slot)

    check_before_posting(checker, regs, out)
    check_interrupts(checker, regs, read_log(out / "irq.txt"),
                     ("JobDone", "JobError", "NoDesc", "QueueFull", "Overrun"),
                     ("RingError", "DescError", "NoPost", "CaptureGap"))
    # packet 4 closes with four jobs held and is the only packet without a job
    if check_drop_counters(checker, out, RING_LOG2, mode.cic_ratio, PACKETS - len(SLOTS)) == 0:
        checker.fail("no frame was lost, the ring never reached packet 0's claim")
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
