#!/usr/bin/env python3
import math
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "dr_common"))
import dr_case  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])

# W_r = 1,024 and L = 4,096 at both ends, eight hydrophones, the resampler giving one point per
# 128 cycles (64 taps) and the detector holding the reference bank for most cycles.
WIN, LEN, TAPS, CHANNELS = 1024, 4096, 64, 8


def pass_cost(win, length, taps, channels):
    """Cycle cost of the pass from the formula of the specification's cycle cost table."""
    size = 2 * win + 1
    points = 1 << (length + 2 * win - 1).bit_length()
    per_span = ((length + 2 * win) * 2 * taps
                + 2 * channels * (1.75 * points + 100)
                + 2 * channels * size)
    alignment = math.ceil(size / 8) * (size + 36)
    snapshots = 2 * (length + 8) * max(2 * taps, 18)
    fine = 2 * 33 * channels * 8
    return 2 * per_span + alignment + snapshots + fine


# The pass must stay within the formula's cost plus 10%.
budget = math.ceil(1.1 * pass_cost(WIN, LEN, TAPS, CHANNELS))
case = dr_case.Case(seed=seed, len_pre=LEN, len_post=LEN, win=WIN, delay=-611.3, drift=2.2,
                    ready_pct=40, gap_pct=0, point_period=2 * TAPS - 1, budget=budget)
dr_case.write_case(builddir, case)
print(f"cost formula {pass_cost(WIN, LEN, TAPS, CHANNELS):.0f} cycles, budget {budget}")
