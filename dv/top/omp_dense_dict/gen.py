#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import benchtest  # noqa: E402
import toptest  # noqa: E402

LLR_GAIN = 9 / 256


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 1300)
    # The latency mode with a guard of 16 samples, so every channel takes 32 of 33 atoms.
    mode = toptest.worst_budget_mode(nblk=2)
    mode.lg, mode.lpc = 16, 4
    mode.llr_gain = LLR_GAIN
    plants = toptest.standard_plants(mode, 1, rng, scale=0.004 + rng.uniform(-2e-4, 2e-4))
    benchtest.write(out, rng, toptest.Setup(mode, plants), 1, lead_fb=100,
                    extra=[("wait_cycles", 8_000_000)])


if __name__ == "__main__":
    main()
