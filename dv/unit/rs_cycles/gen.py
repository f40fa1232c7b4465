#!/usr/bin/env python3
import pathlib
import sys
from fractions import Fraction

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])
ONE = rs_model.ONE

# Fast memory; the budget is (N + Lg) 8 T / 4 cycles plus a fixed 400 for fill and drain. The
# fill includes the 16 cycles in which the fetch unit forms the first frame's rotation phase. The
# register slice on W adds a beat of queueing ahead of the port and lets the buffer reads run
# further ahead, so the first block takes 37,170 cycles at T = 64 and 4,797 at T = 8, which is 9
# and 13 fewer than with W taken straight from the word queue.
taps, osr_log2 = {1: (64, 2), 2: (8, 2)}[seed]
n_log2, lg = 8, 32
budget = ((1 << n_log2) + lg) * 8 * taps // 4 + 400
case = rs_model.Case(seed=seed, taps=taps, osr_log2=osr_log2, n_log2=n_log2, lg=lg, nblk=2,
                     rs_step=round(4 * 1.01 * ONE), rs_start=(9000 << 32) + 31337, lat_min=2,
                     lat_max=8, ready_pct=100, valid_pct=100, cycle_budget=budget)
rs_model.write_case(builddir, case)
