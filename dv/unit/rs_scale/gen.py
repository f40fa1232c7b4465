#!/usr/bin/env python3
import pathlib
import sys
from fractions import Fraction

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])
ONE = rs_model.ONE

# a = 0 at OSR 2, +1% at OSR 4, -1% at OSR 2
scale, osr_log2, taps, mask = {1: (Fraction(0), 1, 32, 0xFF),
                               2: (Fraction(1, 100), 2, 16, 0xF3),
                               3: (Fraction(-1, 100), 1, 24, 0x7E)}[seed]
step, _ = rs_model.exact_ratio_step(1 << osr_log2, 1 + scale)
case = rs_model.Case(seed=seed, osr_log2=osr_log2, taps=taps, chan_mask=mask, nblk=2, rs_step=step,
                     lg=16 - 3 * (seed - 1),
                     rs_start=(5000 << 32) + 0x3C00_0000 * seed, t_pre=4990 << 8)
rs_model.write_case(builddir, case)
