#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "cfo_common"))
import cfocase  # noqa: E402

# The true offset lies below the first grid candidate by more than a step, so the grid best
# is candidate 0 and the refinement runs into the lower end of its bracket, where points are
# not evaluated. Three channels give partial sums over one channel.
cfocase.make_case(sys.argv[1], sys.argv[2], {
    "n_log2": 8, "lg": 16, "cp": False, "k0": -40, "dp_log2": 1, "pilots": 40, "edge": 20,
    "start": -64, "step": 64, "count": 4, "refine": 12, "mask": 0x13,
    "cfo": -0.62, "snr": 30.0, "level": 0.5, "base": 0x1_8000_0000,
    "blocks": [(0, 0), (1, 0)],
})
