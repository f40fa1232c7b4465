#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "cfo_common"))
import cfocase  # noqa: E402

# The case of cfo_slow_write, run with slow read data and B responses on time.
cfocase.make_case(sys.argv[1], sys.argv[2], {
    "n_log2": 7, "lg": 16, "cp": False, "k0": -30, "dp_log2": 1, "pilots": 24, "edge": 8,
    "start": 32, "step": 64, "count": 1, "refine": 0, "mask": 0xff,
    "cfo": 0.15, "snr": 30.0, "level": 0.5, "base": 0x0_6000_0000,
    "blocks": [(0, 0), (1, 0)],
})
