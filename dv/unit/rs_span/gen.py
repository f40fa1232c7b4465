#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])
ONE = rs_model.ONE

# Spans of 189 points at step 1 + a with the carrier Doppler removed. Seed 1 runs three spans
# back to back; seed 2 aborts the second one in mid-span and then runs the first again.
# The point output register delays every streamed point by one cycle, so seed 1 takes 6,176,
# 6,176 and 6,185 cycles for its spans and seed 2 takes 12,286 for its first.
if seed == 1:
    case = rs_model.Case(seed=seed, taps=16, nblk=3, n_log2=7, lg=61,
                         rs_step=round(1.0093 * ONE), rs_start=(9000 << 32) + 0x3C3C_3C3C,
                         cd_step=0x0345_6789, t_pre=8990 << 8, lat_max=40)
    rs_model.write_case(builddir, case)
else:
    case = rs_model.Case(seed=seed, taps=32, nblk=2, n_log2=7, lg=61, abort_blk=1,
                         abort_delay=2500, rs_step=round(0.9911 * ONE),
                         rs_start=(5000 << 32) + 77, cd_step=-0x0234_5678, t_pre=4990 << 8,
                         lat_max=80)
    rs_model.write_case(builddir, case, nblk_model=1)
