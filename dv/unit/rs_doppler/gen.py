#!/usr/bin/env python3
import pathlib
import sys
from fractions import Fraction

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])
ONE = rs_model.ONE

# fc/B = 35 at OSR 2 and a = 1%: the carrier turns a fc/fb = 0.175 cycles per frame.
scale = 0.01
step = round(2 * (1 + scale) * ONE)
cd_step = round(scale * 35 / 2 * ONE)
tones = [(f / (2 * (1 + scale)), 6000.0, -1) for f in (-0.3, -0.1, 0.15, 0.3)]
case = rs_model.Case(seed=seed, taps=32, nblk=2, n_log2=8, lg=0, rs_step=step, cd_step=cd_step,
                     signal="tones", tones=tones, amplitude=0, rs_start=(8000 << 32) + 12345,
                     t_pre=7900 << 8)
rs_model.write_case(builddir, case)
