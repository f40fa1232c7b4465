#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "cfo_common"))
import cfocase  # noqa: E402

# Slot 0 gets SLVERR on the first window burst of channel 0 and on its info words, so its
# blocks must report axi_error and still finish. Blocks in slot 1 are checked in full, at the
# smallest N and with no guard. The comb lies wholly above DC.
cfocase.make_case(sys.argv[1], sys.argv[2], {
    "n_log2": 7, "lg": 0, "cp": False, "k0": 1, "dp_log2": 1, "pilots": 32, "edge": 8,
    "start": -128, "step": 64, "count": 4, "refine": 4, "mask": 0x81,
    "cfo": 0.15, "snr": 30.0, "level": 0.5, "base": 0x0_4000_0000,
    "blocks": [(0, 0), (1, 0), (0, 0), (1, 0)],
})
