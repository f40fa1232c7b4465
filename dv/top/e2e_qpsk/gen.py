#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import benchtest  # noqa: E402
import toptest  # noqa: E402

PACKETS = 2
# Fixed, because the gain goes out with the configuration before any sample exists. At 15 dB
# per hydrophone it puts the median data LLR near 24 LSB.
LLR_GAIN = 13 / 256


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed)
    mode = toptest.e2e_mode()
    mode.llr_gain = LLR_GAIN
    plants = toptest.standard_plants(mode, 1, rng, scale=0.005 + rng.uniform(-2e-4, 2e-4))
    setup = toptest.Setup(mode, plants * PACKETS)
    benchtest.write(out, rng, setup, PACKETS, pinned=False)


if __name__ == "__main__":
    main()
