#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "cfo_common"))
import cfocase  # noqa: E402

# The smallest N on eight channels with a grid of one candidate and no refinement, so the
# demodulation transforms leave the engine back to back while the writer waits for its B
# responses. The comb runs from -30 through DC to 16.
cfocase.make_case(sys.argv[1], sys.argv[2], {
    "n_log2": 7, "lg": 16, "cp": False, "k0": -30, "dp_log2": 1, "pilots": 24, "edge": 8,
    "start": 32, "step": 64, "count": 1, "refine": 0, "mask": 0xff,
    "cfo": 0.15, "snr": 30.0, "level": 0.5, "base": 0x0_6000_0000,
    "blocks": [(0, 0), (1, 0)],
})
