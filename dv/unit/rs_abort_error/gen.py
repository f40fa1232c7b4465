#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])
ONE = rs_model.ONE

# Block 1 meets SLVERR on eight ring frames, block 2 is aborted before its setup ends and a
# fresh job follows.
delay = {1: 0, 2: 3, 3: 7}[seed]
case = rs_model.Case(seed=seed, taps=16, nblk=3, n_log2=7, lg=5, abort_blk=2, abort_delay=delay,
                     rs_step=round(2 * 1.0057 * ONE), rs_start=(6000 << 32) + 0x0F0F_0F0F,
                     cd_step=0x0222_2222, t_pre=5990 << 8, lat_max=40)
rs_model.write_case(builddir, case, nblk_model=2)
