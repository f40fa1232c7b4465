#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "cfo_common"))
import cfocase  # noqa: E402

# The comb lies wholly below DC (-81 to -3), and one of its bins is marked data in the map,
# so every channel must raise the mismatch flag.
cfocase.make_case(sys.argv[1], sys.argv[2], {
    "n_log2": 8, "lg": 48, "cp": True, "k0": -81, "dp_log2": 1, "pilots": 40, "edge": 16,
    "start": -256, "step": 64, "count": 8, "refine": 12, "mask": 0x5a,
    "cfo": -0.35, "snr": 30.0, "level": 0.7, "base": 0x0_8000_1000,
    "wrong_map": True,
    "blocks": [(1, 0), (0, 0)],
})
