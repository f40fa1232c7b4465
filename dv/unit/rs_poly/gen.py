#!/usr/bin/env python3
import pathlib
import sys
from fractions import Fraction

import numpy as np
from scipy import signal

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])

if seed == 1:
    # Rational ratio 129/64 = OSR (1 + 1/128): every output lands exactly on a phase, so
    # resample_poly with the same prototype gives the same sum.
    up, down = 64, 129
    step, exact = rs_model.exact_ratio_step(2, Fraction(129, 128))
    assert exact
    start_out = 40
    ring_origin = 1000
    case = rs_model.Case(seed=seed, taps=16, nblk=2, rs_step=step, preload_from=ring_origin,
                         rs_start=(ring_origin << 32) + start_out * down * rs_model.ONE // up)
else:
    # Every output at mu = 63.5 / 64 uses phases 63 and 64 with weight 1/2.
    case = rs_model.Case(seed=seed, taps=12, nblk=1, chan_mask=0x5B, rs_step=2 * rs_model.ONE,
                         rs_start=(3000 << 32) + (127 << 25))
    up = down = start_out = ring_origin = None

ring_first, ring, proto_q, table, expect = rs_model.write_case(builddir, case)

if seed == 1:
    # Independent check of the model: resample_poly on the same frames.
    x = ring[ring_origin - ring_first:]
    y = signal.resample_poly(x, up, down, axis=0, window=proto_q / 2 ** 17 / up, padtype="constant")
    count = case.count * case.nblk
    ref = y[start_out:start_out + count]
    model = expect.reshape(count, 8)
    diff = np.max(np.abs(ref - model))
    print(f"model against resample_poly: largest difference {diff:.2e}")
    if diff > 1e-6:
        sys.exit("model and resample_poly disagree")
else:
    phases = {((p & (rs_model.ONE - 1)) >> 26) for p in rs_model.positions(case, 0, case.count)}
    if phases != {63}:
        sys.exit(f"case does not sit on the last phase: {phases}")
