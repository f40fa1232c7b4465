#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import benchtest  # noqa: E402
import toptest  # noqa: E402

PACKETS = 2
# Fixed, because the gain goes out with the configuration before any sample exists. At 15 dB
# per hydrophone it puts the median data LLR near 24 LSB.
LLR_GAIN = 13 / 256


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed)
    mode = toptest.e2e_mode()
    mode.llr_gain = LLR_GAIN
    plants = toptest.standard_plants(mode, 1, rng, scale=0.005 + rng.uniform(-2e-4, 2e-4))
    setup = toptest.Setup(mode, plants * PACKETS)
    benchtest.write(out, rng, setup, PACKETS, pinned=False)


if __name__ == "__main__":
    main()
