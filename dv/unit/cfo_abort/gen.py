#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "cfo_common"))
import cfocase  # noqa: E402

# The guard spans two tail bursts. Aborts come in the first cycle, at random points of the
# grid, refinement and demodulation, and late in the demodulation pass, each followed by a
# normal block that must still be correct. Pilot 15 of the comb sits on DC.
cfocase.make_case(sys.argv[1], sys.argv[2], {
    "n_log2": 8, "lg": 96, "cp": False, "k0": -30, "dp_log2": 1, "pilots": 32, "edge": 20,
    "start": -256, "step": 64, "count": 8, "refine": 6, "mask": 0x0f,
    "cfo": 0.2, "snr": 30.0, "level": 0.5, "base": 0x1_0000_0000,
    "blocks": [(0, 1), (1, 0), (0, -3000), (1, 0), (0, -22000), (1, 0), (0, 24500), (0, 0)],
})
