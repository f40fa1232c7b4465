#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])
ONE = rs_model.ONE

case = rs_model.Case(seed=seed, taps=16, nblk=2, lg=3 * seed, rs_step=round(2 * 0.9933 * ONE),
                     rs_start=(7000 << 32) + 0x7654_3210, cd_step=-0x0111_1111 * seed,
                     t_pre=6995 << 8, lat_max=60)
rs_model.write_case(builddir, case, nblk_model=1)
