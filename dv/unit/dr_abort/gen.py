#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "dr_common"))
import dr_case  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])

# The pass of this case takes about 36,000 cycles: the preamble span and its correlation, the
# postamble span and its correlation, the search, then two snapshot chunks with their fine timing.
# Seeds 1, 9, 2, 3 and 6 abort while the preamble span is written to scratch, in the preamble
# correlation, in the postamble correlation, in the preamble's fine timing and in the postamble
# snapshot; seeds 4 and 5 answer the postamble span and the preamble snapshot with an AXI error.
# Seeds 10 and 11 answer the correlation's spectrum writes and its reads of channel 0's span with
# SLVERR in scratch. Seeds 7 and 8 have a window of three lags and an empty hydrophone mask, which
# must end with RefineNoPeak at once. Seeds 12 and 13 abort while the preamble snapshot request
# is offered. The registered request still shows in the abort's cycle, and in seed 13 the bench's
# resampler takes it there, so the pass must drain that span.
settings = {1: dict(abort_at=150), 2: dict(abort_at=21000), 3: dict(abort_at=30500),
            4: dict(error_span=1), 5: dict(error_span=2), 6: dict(abort_at=32000),
            7: dict(win=3), 8: dict(chan_mask=0), 9: dict(abort_at=700),
            10: dict(error_span=100), 11: dict(error_span=101), 12: dict(abort_at=26738),
            13: dict(abort_at=26701)}
settings[seed].setdefault("win", 24)
case = dr_case.Case(seed=10 + seed, len_pre=256, len_post=256, **settings[seed])
dr_case.write_case(builddir, case)
