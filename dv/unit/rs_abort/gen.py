#!/usr/bin/env python3
import pathlib
import sys
from fractions import Fraction

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])
ONE = rs_model.ONE

# Abort block 1 during its first reads, in mid-block, and near its end, with slow memory.
delay = {1: 5, 2: 3000, 3: 8500}[seed]
case = rs_model.Case(seed=seed, taps=32, nblk=2, n_log2=7, lg=0, abort_blk=1, abort_delay=delay,
                     rs_step=round(2 * 1.0071 * ONE), rs_start=(3000 << 32) + 999, lat_max=80,
                     cd_step=0x0765_4321, t_pre=2990 << 8)
rs_model.write_case(builddir, case, nblk_model=1)
