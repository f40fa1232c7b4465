#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import benchtest  # noqa: E402
import toptest  # noqa: E402

LLR_GAIN = 12 / 256
LEAD_FB = 400


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 100)
    mode = toptest.e2e_mode()
    mode.llr_gain = LLR_GAIN
    plants = toptest.standard_plants(mode, 1, rng, scale=0.005) * 2
    setup = toptest.Setup(mode, plants)

    # Reset in the second block of packet 0, held over 4 or 8 whole frames after the one it cuts.
    # Every lost frame moves the device's decimation grid by a quarter sample at R = 2, which the
    # peak times of packet 1 show. The frames lost are the one cut, those held and, as the
    # specification allows, one that the DDC had not read yet.
    middle = mode.d0 + int(1.5 * mode.block_fb)
    held = 4 * (1 + int(rng.integers(0, 2)))
    frame = benchtest.stream_frame(setup, LEAD_FB, middle)
    benchtest.write(out, rng, setup, 2, lead_fb=LEAD_FB, gap_fb=1500,
                    extra=[("tdm_reset", f"{frame} {held}")])
    (out / "lost.txt").write_text(f"{held + 1} {held + 2}\n")


if __name__ == "__main__":
    main()
