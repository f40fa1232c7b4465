#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import benchtest  # noqa: E402
import toptest  # noqa: E402

BLOCKS = 2
LLR_GAIN = 10 / 256
LATER_PATH_GAIN = 0.5


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 600)
    mode = toptest.worst_budget_mode(nblk=BLOCKS)
    mode.llr_gain = LLR_GAIN
    plants = toptest.standard_plants(mode, 1, rng, scale=0.004 + rng.uniform(-2e-4, 2e-4),
                                     snr_db=20.0, paths=16)
    # At the standard gains fifteen later paths hold three quarters of the energy, the preamble's
    # normalized peak falls below the threshold and the detector can sync on a later path, which
    # leaves the earlier ones outside the guard. Halving them keeps the first path in front.
    for path in plants[0].paths[1:]:
        path.gain *= LATER_PATH_GAIN
    benchtest.write(out, rng, toptest.Setup(mode, plants), 1, lead_fb=100,
                    extra=[("wait_cycles", 8_000_000)])
    print(f"air time {mode.packet_fb / mode.fb * toptest.modes.CORE_HZ:.0f} cycles")


if __name__ == "__main__":
    main()
