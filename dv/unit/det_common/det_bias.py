#!/usr/bin/env python3
"""Bias of the fine-timing algorithm against a planted delay, in floating point, by signal band.

Runs outside CI: python3 dv/unit/det_common/det_bias.py
"""
import numpy as np

import det_model as dm

LENGTH = 256
TRIALS = 12


def worst_error(kind, band, rng):
    errors = []
    for _ in range(TRIALS):
        if kind == "chirp":
            wave = lambda t: dm.chirp(t, LENGTH, band)
        else:
            wave = dm.PnWave(LENGTH, rng, band)
        ref = dm.quantize_ref(wave, LENGTH)
        start = 300 + rng.uniform(0, 1)
        signal = np.zeros(900, dtype=complex)
        dm.place(signal, wave, LENGTH, start, 1.0)
        x = np.round(signal * 2000)
        corr = {}
        for pos in range(int(start) - 6, int(start) + 7):
            end = pos + LENGTH
            corr[pos] = np.sum(x[pos:end] * np.conj(ref))
        peak = max(corr, key=lambda p: abs(corr[p]))
        values = [corr[peak + d] for d in range(-4, 5)]
        errors.append(abs(dm.fine_time(values, peak) - start))
    return max(errors)


def main():
    rng = np.random.default_rng(5)
    print("band (cycles per sample)  reference  worst error (1/256 sample)")
    for band in (0.2, 0.25, 0.35, 0.4):
        for kind in ("chirp", "pn"):
            print(f"+-{band:<23} {kind:<10} {worst_error(kind, band, rng) * 256:.1f}")


if __name__ == "__main__":
    main()
