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
    # One channel for both packets, so the peak-time bias against the model is the same in both
    # and cancels in the grid check.
    plants = toptest.standard_plants(mode, 1, rng, scale=0.005) * 2
    setup = toptest.Setup(mode, plants)
    toptest.run_model(setup, seed + 100, gap_fb=1500)
    toptest.write_common(setup, out, toptest.load_regs(), descriptors=2, capture=False)

    # Reset in the second block of packet 0, held over 4 or 8 whole frames after the one it cuts.
    # Every lost frame moves the device's decimation grid by a quarter sample at R = 2, which the
    # peak times of packet 1 show. The frames lost are the one cut, those held and, as the
    # specification allows, one that the DDC had not read yet.
    middle = mode.d0 + int(1.5 * mode.block_fb)
    frame = toptest.frame_of(setup, 0, middle)
    held = 4 * (1 + int(rng.integers(0, 2)))
    (out / "reset.txt").write_text(f"{frame} {held}\n")
    toptest.save_expected(setup, out, {"expected_jobs": 2, "lost_frames": [held + 1, held + 2],
                                       "frames_per_sample": 2 * mode.cic_ratio})
    (out / "jobs.txt").write_text("2\n")


if __name__ == "__main__":
    main()
