#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import benchtest  # noqa: E402
import toptest  # noqa: E402

LLR_GAIN = 14 / 256
LEAD_FB = 400


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 200)
    mode = toptest.e2e_mode()
    mode.llr_gain = LLR_GAIN
    setup = toptest.Setup(mode, toptest.standard_plants(mode, 1, rng, scale=0.005) * 2)

    # Reset once packet 0's postamble is in and its job is moving data. After it every register
    # is back at its reset value, so the host sets the block up again and posts one fresh
    # descriptor for packet 1.
    frame = benchtest.stream_frame(setup, LEAD_FB, mode.packet_fb + 40)
    cycles = 8 + int(rng.integers(0, 16))
    extra = [("jobs", 1), ("core_reset", f"{frame} {cycles}")]
    regs = benchtest.write(out, rng, setup, 2, lead_fb=LEAD_FB, gap_fb=1500, pinned=False,
                           descriptors=1, extra=extra)
    toptest.host_config(setup, regs, descriptors=1).save(out / "config_after.txt")


if __name__ == "__main__":
    main()
