#!/usr/bin/env python3
import pathlib
import sys
from fractions import Fraction

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])
ONE = rs_model.ONE

# A 512-frame ring whose end falls inside block 0. Seed 2 runs two blocks and commits one
# frame every 40 cycles, slower than the blocks read, so reads wait on the committed pointer
# and later frames replace earlier ones in the ring.
step = round(2 * 0.9947 * ONE)
case = rs_model.Case(seed=seed, taps=16, ring_log2=9, lg=7, nblk=seed,
                     rs_step=step, rs_start=(1400 << 32) + 0x1234_5678, cd_step=-0x0345_6789,
                     t_pre=1390 << 8)
first, last = rs_model.block_frames(case, 0)
assert first // 512 != last // 512, "block 0 must straddle the ring end"
if seed == 2:
    case.commit_start = first + 24
    case.commit_period = 40
rs_model.write_case(builddir, case)
