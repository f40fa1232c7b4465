#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "dr_common"))
import dr_case  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])

# W_r = 1,024 and L = 4,096 at both ends, eight hydrophones, the resampler giving one point per
# 128 cycles (64 taps) and the correlator holding the reference bank for most cycles. The
# specification bounds the pass at 20.5 M cycles in this mode.
case = dr_case.Case(seed=seed, len_pre=4096, len_post=4096, win=1024, delay=-611.3, drift=2.2,
                    ready_pct=40, gap_pct=0, point_period=127, budget=20_500_000)
dr_case.write_case(builddir, case)
