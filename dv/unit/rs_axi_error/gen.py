#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])
ONE = rs_model.ONE

case = rs_model.Case(seed=seed, taps=8 * seed, nblk=4, lg=5, rs_step=round(2 * 1.0057 * ONE),
                     rs_start=(6000 << 32) + 0x0F0F_0F0F, cd_step=0x0222_2222 * seed,
                     t_pre=5990 << 8, lat_max=40)
rs_model.write_case(builddir, case)
