#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "cfo_common"))
import cfocase  # noqa: E402

# Eight channels with the largest grid and refinement, so one block costs 44 evaluations
# per channel and the cycle count can be set against the budget. The comb runs from -37
# up through DC to 25, so its first run starts at pilot 19 in the last lane of a beat.
cfocase.make_case(sys.argv[1], sys.argv[2], {
    "n_log2": 8, "lg": 32, "cp": False, "k0": -37, "dp_log2": 1, "pilots": 32, "edge": 20,
    "start": -2048, "step": 128, "count": 32, "refine": 12, "mask": 0xff,
    "cfo": 0.3, "snr": 30.0, "level": 0.5, "base": 0x2_4000_0000,
    "blocks": [(0, 0)],
})
