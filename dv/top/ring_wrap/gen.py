#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import benchtest  # noqa: E402
import toptest  # noqa: E402

RING_LOG2 = 12
LLR_GAIN = 11 / 256


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 400)
    mode = toptest.e2e_mode()
    mode.ring_log2 = RING_LOG2
    mode.llr_gain = LLR_GAIN

    # The packet starts about 1,100 frames before the ring end and ends about 1,000 after it.
    lead = (1 << RING_LOG2) - mode.packet_fb // 2 + int(rng.integers(-64, 64))
    plants = toptest.standard_plants(mode, 1, rng, scale=0.005)
    benchtest.write(out, rng, toptest.Setup(mode, plants), 1, lead_fb=lead, pinned=False)


if __name__ == "__main__":
    main()
