#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import scene  # noqa: E402
import setting  # noqa: E402
import toptest  # noqa: E402
import topscene  # noqa: E402
from topcheck import Checker  # noqa: E402

# half an ADC frame at R 2, in samples
TIME_SPREAD = 0.125


def main():
    out = Path(sys.argv[1])
    mode = setting.test_mode()
    setup, same_length = topscene.reference_run(out, mode, scene.read(out / "scene.txt"))

    # model: packet 0 times out, packet 1 is found inside its window and decodes
    problems = [] if same_length else ["noisy and noise-free captures differ in length"]
    statuses = [r.status for r in setup.results]
    print(f"model: {len(statuses)} packets, {statuses}")
    if statuses != ["no_postamble", "ok"]:
        problems.append(f"model packets {statuses}, expected no_postamble then ok")
    else:
        offset = setup.results[1].t_pre - setup.results[0].t_pre
        print(f"model: packet 1 preamble {offset:.2f} samples after packet 0's, "
              f"L_nom {mode.l_nom}, window +-{topscene.window_half(mode)}")
        problems += topscene.model_quality(setup.results[1], setup.scene.packets[1].bits)
    for text in problems:
        print("FAIL scenario: " + text)
    if problems:
        return 1

    # The plant scale of a result is read from the plant list, which is one channel here.
    toptest.save_expected(setup, out, {"expected_jobs": 2})
    checker = Checker(out)
    model = setup.results
    topscene.check_no_postamble(checker, 0, "packet 0", model[0].t_pre)
    checker.check_packet(1, 1)
    irq = topscene.read_irq(out)
    topscene.check_irq(checker, irq["irq_causes"],
                       {topscene.IRQ_JOB_DONE: True, topscene.IRQ_NO_POST: True,
                        topscene.IRQ_JOB_ERROR: True, topscene.IRQ_NO_DESC: False,
                        topscene.IRQ_OVERRUN: False})
    if (irq["status"] >> topscene.STATUS_CLAIMS_HELD) & 1:
        checker.fail(f"a claim is still held after both jobs, STATUS {irq['status']:08x}")
    topscene.check_time_offsets(checker, [
        ("packet 1 t_pre", 1, "t_pre", model[1].job_t_pre),
        ("packet 1 t_post", 1, "t_post", model[1].job_t_post),
    ], TIME_SPREAD)
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
