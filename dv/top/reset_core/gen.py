#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import toptest  # noqa: E402


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed + 200)
    mode = toptest.e2e_mode()
    plants = toptest.standard_plants(mode, 2, rng, scale=0.005)
    setup = toptest.Setup(mode, plants)
    toptest.run_model(setup, seed + 200, gap_fb=1500)
    regs = toptest.load_regs()
    toptest.write_common(setup, out, regs, descriptors=1)

    # After the reset every register is back at its reset value, so the host sets the
    # block up again and posts one fresh descriptor for packet 1.
    toptest.host_config(setup, regs, descriptors=1).save(out / "config_after.txt")
    toptest.save_expected(setup, out, {"expected_jobs": 1})

    # Reset once packet 0's postamble is in and its job is moving data.
    frame = toptest.frame_of(setup, 0, mode.packet_fb + 40)
    (out / "reset.txt").write_text(f"{frame} {8 + int(rng.integers(0, 16))}\n")
    (out / "jobs.txt").write_text("1\n")


if __name__ == "__main__":
    main()
