#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])
ONE = rs_model.ONE

# Span 1 reads eight frames that answer SLVERR; spans 0 and 2 must be unaffected.
case = rs_model.Case(seed=seed, taps=16, nblk=3, n_log2=7, lg=61, rs_step=round(1.0041 * ONE),
                     rs_start=(7000 << 32) + 0x0F0F_0F0F, cd_step=0x0222_2222,
                     t_pre=6990 << 8, lat_max=40)
rs_model.write_case(builddir, case)
