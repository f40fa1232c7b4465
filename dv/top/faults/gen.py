#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import benchtest  # noqa: E402
import toptest  # noqa: E402

DEAD = 3
CLIPPING = 5
OVERDRIVE = 40.0
LLR_GAIN = 12 / 256


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 300)
    mode = toptest.e2e_mode()
    mode.llr_gain = LLR_GAIN
    plants = toptest.standard_plants(mode, 1, rng, scale=0.005)
    extra = [("missing_post", 0), ("level", f"{DEAD} 0.0"), ("level", f"{CLIPPING} {OVERDRIVE}")]
    benchtest.write(out, rng, toptest.Setup(mode, plants * 2), 2, gap_fb=400, pinned=False,
                    extra=extra)


if __name__ == "__main__":
    main()
