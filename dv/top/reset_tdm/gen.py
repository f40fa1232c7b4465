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
    rng = np.random.default_rng(seed + 100)
    mode = toptest.e2e_mode()
    plants = toptest.standard_plants(mode, 2, rng, scale=0.005)
    setup = toptest.Setup(mode, plants)
    toptest.run_model(setup, seed + 100, gap_fb=1500)
    toptest.write_common(setup, out, toptest.load_regs(), descriptors=2)
    toptest.save_expected(setup, out, {"expected_jobs": 2})

    # Reset in the second block of packet 0, for 200 bit clocks plus a seeded jitter.
    middle = mode.d0 + int(1.5 * mode.block_fb)
    frame = toptest.frame_of(setup, 0, middle)
    (out / "reset.txt").write_text(f"{frame} {200 + int(rng.integers(0, 64))}\n")
    (out / "jobs.txt").write_text("2\n")


if __name__ == "__main__":
    main()
