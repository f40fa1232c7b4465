#!/usr/bin/env python3
import pathlib
import sys
from fractions import Fraction

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])
ONE = rs_model.ONE

# Seed 1: a ratio with no exact 32-bit step; seed 2: 1 + a = 1029/1024, which has one.
ratio = {1: Fraction(10031415926, 10000000000), 2: Fraction(1029, 1024)}[seed]
step, exact = rs_model.exact_ratio_step(2, ratio)
case = rs_model.Case(seed=seed, n_log2=7, lg=9, taps=4, nblk=24, rs_step=step,
                     rs_start=(70000 << 32) + 0x9E37_79B9, cd_step=0x0123_4567 * seed,
                     t_pre=(69990 << 8) + 17, ring_log2=14)
rs_model.write_case(builddir, case)
with open(pathlib.Path(builddir) / "ratio.txt", "w") as f:
    f.write(f"{ratio.numerator} {ratio.denominator} {int(exact)}\n")
