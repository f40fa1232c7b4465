#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "cfo_common"))
import cfocase  # noqa: E402

# The largest transform with a long guard folded over 24 tail bursts, one channel and a
# short search to keep the run time down. The comb crosses DC at pilot 450, so both runs
# write parts of the same beat of the pilot array.
cfocase.make_case(sys.argv[1], sys.argv[2], {
    "n_log2": 13, "lg": 1500, "cp": False, "k0": -1799, "dp_log2": 2, "pilots": 900, "edge": 300,
    "start": -128, "step": 128, "count": 3, "refine": 3, "mask": 0x20,
    "cfo": 0.3, "snr": 30.0, "level": 0.5, "base": 0x3_0000_0000,
    "blocks": [(1, 0)],
})
