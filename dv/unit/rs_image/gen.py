#!/usr/bin/env python3
import pathlib
import sys
from fractions import Fraction

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])
ONE = rs_model.ONE

# Channel c carries one tone in the image band, channels 6 and 7 one in the passband.
osr = 2 if seed == 1 else 4
step = round(osr * 1.003 * ONE)
_, stop = rs_model.proto_design.band_edges(osr, 64)
image = [stop * 1.02 + k * (0.49 - stop * 1.02) / 5 for k in range(6)]
tones = [(f, 8000.0, ch) for ch, f in enumerate(image)]
tones += [(0.1 / osr, 8000.0, 6), (-0.35 / osr, 8000.0, 7)]
case = rs_model.Case(seed=seed, taps=64, osr_log2=seed, n_log2=8, lg=0, nblk=2, rs_step=step,
                     signal="tones", tones=tones, rs_start=(20000 << 32) + 77777)
rs_model.write_case(builddir, case)
