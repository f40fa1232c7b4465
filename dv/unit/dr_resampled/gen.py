#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "rs_common"))
sys.path.insert(0, str(HERE.parent / "dr_common"))
import dr_case  # noqa: E402
import rs_model  # noqa: E402
import refine  # noqa: E402

builddir, seed = pathlib.Path(sys.argv[1]), int(sys.argv[2])
ONE = rs_model.ONE

# The ring holds two arrivals of each reference, with the carrier Doppler put on, and noise. The
# resampler reads the spans for the pass, and the model reads the same ring with the resampler's
# exact positions, phases and prototype before it refines.
TAPS = 16
WIN = {1: 20, 2: 70}[seed]
LEN_PRE, LEN_POST = {1: (128, 160), 2: (200, 96)}[seed]
MASK = {1: 0xFF, 2: 0xB7}[seed]
RATIO = round((1 + {1: 2.7e-4, 2: -6.1e-4}[seed]) * ONE)
CD_STEP = {1: 0x0123_4567, 2: -0x0345_6789}[seed]
T_PRE, T_POST = (5000 << 8) + 91, (7400 << 8) + 37
DELAY = {1: (2.4, 1.7), 2: (-5.3, -3.9)}[seed]

rs_case = rs_model.Case(taps=TAPS, osr_log2=1, rs_bank=1)
proto_q, table = rs_model.prototype(rs_case)
coef = table.astype(float) / 2 ** 17

starts = [(t << 24) - WIN * RATIO for t in (T_PRE, T_POST)]
lengths = [LEN_PRE + 2 * WIN, LEN_POST + 2 * WIN]
ring_first = (starts[0] >> 32) - TAPS - 40
ring_last = ((starts[1] + lengths[1] * RATIO) >> 32) + TAPS + 40
frames = np.arange(ring_first, ring_last + 1)

rng = np.random.default_rng(seed)
case = dr_case.Case(seed=seed, len_pre=LEN_PRE, len_post=LEN_POST, win=WIN, chan_mask=MASK)
refs = [dr_case.reference(case, LEN_PRE, rng, post=False),
        dr_case.reference(case, LEN_POST, rng, post=True)]
ring = 1500 * (rng.standard_normal((len(frames), 8)) + 1j * rng.standard_normal((len(frames), 8)))
for ref, t, delay in zip(refs, (T_PRE, T_POST), DELAY):
    for offset, scale in ((0.0, 1.0), (4.5, 0.5)):
        row = dr_case.shifted(ref, len(frames), t / 256 - ring_first + delay + offset)
        gains = scale * 25 * (rng.standard_normal(8) + 1j * rng.standard_normal(8))
        ring += row[:, None] * gains[None, :]
turns = ((CD_STEP * (frames - ring_first)) % ONE) / ONE
ring *= np.exp(2j * np.pi * turns)[:, None]
ring = np.clip(np.round(ring.real), -32768, 32767) + 1j * np.clip(np.round(ring.imag), -32768, 32767)


def read_span(start, count):
    """Float read of the resampler at start + j ratio, rotation origin at the span's frame."""
    origin = start >> 32
    out = np.zeros((count, 8), dtype=complex)
    for j in range(count):
        pos = start + j * RATIO
        base, mu = pos >> 32, pos & (ONE - 1)
        phase, weight = mu >> 26, (mu & ((1 << 26) - 1)) / (1 << 26)
        c = coef[phase, :TAPS] * (1 - weight) + coef[phase + 1, :TAPS] * weight
        taps = base + TAPS // 2 - np.arange(TAPS)
        rotation = np.exp(2j * np.pi * ((-CD_STEP * (taps - origin)) % ONE) / ONE)
        out[j] = c @ (ring[taps - ring_first] * rotation[:, None])
    return np.round(out.real) + 1j * np.round(out.imag)


spans = [read_span(s, n).T for s, n in zip(starts, lengths)]
# The testbench leaves Lg at 0, so the interval bound is the coarse error alone.
result = refine.refine_profile(spans[0], spans[1], refs[0], refs[1], WIN, MASK,
                               bound=refine.modes.REFINE_COARSE_ERROR)

with open(builddir / "ring.hex", "w") as f:
    for frame in ring:
        value = 0
        for ch, sample in enumerate(frame):
            value |= ((int(sample.imag) & 0xFFFF) << 16 | (int(sample.real) & 0xFFFF)) << (32 * ch)
        f.write(f"{value:064x}\n")
with open(builddir / "proto.hex", "w") as f:
    for value in table.reshape(-1):
        f.write(f"{int(value) & 0x3FFFF:05x}\n")
tables = np.zeros((4, dr_case.REF_DEPTH), dtype=int)
tables[0, :LEN_PRE] = [dr_case.word16(v) for v in refs[0]]
tables[3, :LEN_POST] = [dr_case.word16(v) for v in refs[1]]
with open(builddir / "ref.hex", "w") as f:
    for value in tables.reshape(-1):
        f.write(f"{value:04x}\n")
with open(builddir / "cfg.txt", "w") as f:
    f.write(f"{LEN_PRE} {LEN_POST} {WIN} {MASK:x} 0 1\n")
    f.write(f"{T_PRE:x} {T_POST:x} {RATIO:x} {CD_STEP & 0xFFFFFFFF:x}\n")
    f.write(f"{TAPS} {ring_first} {len(frames)} 1\n")
    f.write(f"{dr_case.scratch_layout(LEN_PRE, LEN_POST, WIN)[1]}\n")
np.savez(builddir / "case.npz", profile_pre=result.profile_pre, profile_post=result.profile_post,
         grid_pre=result.grid_pre, grid_post=result.grid_post, corr_pre=result.corr_pre,
         corr_post=result.corr_post,
         numbers=np.array([result.align, result.lag_pre, result.lag_post, result.fine_pre,
                           result.fine_post, WIN, T_PRE, T_POST, RATIO, 0, -1, 0],
                          dtype=np.int64))
print(f"model: align {result.align}, lags {result.lag_pre} {result.lag_post}, "
      f"fine {result.fine_pre} {result.fine_post}")
