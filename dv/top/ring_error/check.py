#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE.parent / "status_errors"))
sys.path.insert(0, str(HERE))

import descriptor  # noqa: E402
import status_mode  # noqa: E402
from gen import ERROR_FRAME, LLR_GOOD_BYTES, PACKETS  # noqa: E402
from status_mode import check_interrupts, read_log  # noqa: E402
from topcheck import SIGN_AGREEMENT, SIGN_MAGNITUDE  # noqa: E402

STATUS_OVERRUN = 2
STATUS_AXI_ERROR = 4
BURST_FRAMES = 8
TIME_MASK = (1 << 56) - 1


def completion(out, slot):
    return descriptor.unpack_completion(descriptor.read_dump(out / f"desc_{slot}.hex"))


def check_error_burst(checker, out, meta, mode):
    """The failed ring burst must hold frames of packet 0. Device frame indices are found from
    packet 2's times against the model's, since the capture start is not pinned."""
    offset = (completion(out, 2)["t_pre"] & TIME_MASK) / 256 - meta["packets"][2]["job_t_pre"]
    first = meta["packets"][0]["job_t_pre"] + offset
    last = meta["packets"][0]["job_t_post"] + offset + mode.post_len
    checker.rows.append(("ring error", "frames", f"{ERROR_FRAME} to {ERROR_FRAME + 7}",
                         f"packet 0 in frames {first:.1f} to {last:.1f}"))
    if not (first <= ERROR_FRAME and ERROR_FRAME + BURST_FRAMES - 1 <= last):
        checker.fail("the failed ring burst lies outside packet 0, the scene did not run",
                     "ring.burst_place")


def check_ring_counts(checker, out):
    """One ring burst answered with an error, eight frames in DROP_FRAMES, no packet dropped."""
    errors = sum(1 for line in (out / "ring_bursts.txt").read_text().splitlines()
                 if line.startswith("b ") and int(line.split()[2]) != 0)
    _, frames, packets = (int(v) for v in read_log(out / "irq.txt")["drop_counts"])
    checker.rows.append(("drop counters", "DROP_FRAMES", str(frames),
                         f"{errors} ring bursts with an error, DROP_PACKETS {packets}"))
    if errors != 1:
        checker.fail(f"{errors} ring bursts answered with an error, the scene plants one",
                     "ring.error_bursts")
    if frames != BURST_FRAMES * errors:
        checker.fail(f"DROP_FRAMES {frames}, expected {BURST_FRAMES * errors}", "ring.drop_frames")
    if packets != 0:
        checker.fail(f"DROP_PACKETS {packets}, no packet is dropped", "ring.drop_packets")


def check_overrun_job(checker, out):
    cpl = completion(out, 0)
    checker.check_status(0, STATUS_OVERRUN, "packet 0 (ring write SLVERR)", "packet0.status")
    checker.rows.append(("packet 0", "overrun job",
                         f"{cpl['blocks']} blocks, {cpl['llr_bytes']} LLR bytes", ""))
    for name in ("blocks", "llr_count", "llr_bytes", "cir_bytes"):
        if cpl[name] != 0:
            checker.fail(f"packet 0: completion field {name} is {cpl[name]} for an OVERRUN job",
                         "packet0.output_fields")
    for name in ("llr", "cir"):
        if any(descriptor.read_dump(out / f"{name}_0.hex")):
            checker.fail(f"packet 0: the {name.upper()} buffer was written", "packet0.buffers")


def check_refused_llr(checker, out):
    """AXI_ERROR after refused LLR writes: the LLR bytes count up to the first burst with an
    error response, and the bytes before it hold the model's LLRs."""
    cpl = completion(out, 1)
    checker.check_status(1, STATUS_AXI_ERROR, "packet 1 (LLR write SLVERR)", "packet1.status")
    checker.rows.append(("packet 1", "LLR bytes", str(cpl["llr_bytes"]),
                         f"expected {LLR_GOOD_BYTES}, {cpl['blocks']} blocks"))
    if cpl["llr_bytes"] != LLR_GOOD_BYTES:
        checker.fail(f"packet 1: {cpl['llr_bytes']} LLR bytes reported, the first refused "
                     f"burst starts at byte {LLR_GOOD_BYTES}", "packet1.llr_bytes")
    ref = checker.expected["llr_1"][:LLR_GOOD_BYTES]
    got = descriptor.llr_bytes_to_int(descriptor.read_dump(out / "llr_1.hex"), LLR_GOOD_BYTES)
    strong = np.abs(ref) >= SIGN_MAGNITUDE
    agree = float(np.mean(np.sign(got[strong]) == np.sign(ref[strong]))) if strong.any() else 0.0
    checker.rows.append(("packet 1", "LLR before the error", f"sign {agree:.4f}",
                         f"on {int(strong.sum())} of {LLR_GOOD_BYTES}"))
    if agree < SIGN_AGREEMENT:
        checker.fail(f"packet 1: sign agreement {agree:.4f} on the LLRs written before the error",
                     "packet1.llr_sign")


def main():
    out = Path(sys.argv[1])
    started = status_mode.start_check(out, PACKETS)
    if started is None:
        return 1
    checker, regs, mode = started

    check_error_burst(checker, out, checker.meta, mode)
    check_overrun_job(checker, out)
    check_refused_llr(checker, out)
    checker.check_packet(2, 2)
    check_ring_counts(checker, out)
    check_interrupts(checker, regs, read_log(out / "irq.txt"),
                     ("JobDone", "JobError", "RingError", "Overrun"),
                     ("QueueFull", "DescError", "NoPost", "CaptureGap"))
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
