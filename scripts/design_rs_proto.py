#!/usr/bin/env python3
import argparse
import sys

import numpy as np
from scipy import signal

PHASES = 64
TABLE_PHASES = PHASES + 1
TABLE_TAPS = 64
COEF_FRAC = 17
COEF_WIDTH = 18
ATTEN_DB = 70.0


def kaiser_transition(taps, atten_db=ATTEN_DB):
    """Full transition width of the Kaiser design, in cycles per input sample."""
    return (atten_db - 7.95) / (14.36 * taps)


def band_edges(osr, taps, atten_db=ATTEN_DB):
    """Passband edge and image band start, cycles per input sample (B/2 = 1 / (2 osr))."""
    half = kaiser_transition(taps, atten_db) / 2
    cutoff = 0.5 / osr
    return cutoff - half, cutoff + half


def design(osr, taps=TABLE_TAPS, atten_db=ATTEN_DB):
    """Continuous prototype on a 64-times grid, PHASES * taps + 1 points, centred at zero.

    Point m sits at (m - PHASES * taps / 2) / PHASES input samples, and every phase has
    unit DC gain on average.
    """
    length = PHASES * taps + 1
    beta = signal.kaiser_beta(atten_db)
    proto = signal.firwin(length, 1.0 / (PHASES * osr), window=("kaiser", beta))
    return proto / proto.sum() * PHASES


def quantize(proto):
    limit = 2 ** (COEF_WIDTH - 1)
    return np.clip(np.round(proto * 2 ** COEF_FRAC), -limit, limit - 1).astype(np.int64)


def table(proto_q, taps):
    """Table [phase][tap] for phases 0 to 64: entry h[p][k] = proto[PHASES k + p]."""
    words = np.zeros((TABLE_PHASES, TABLE_TAPS), dtype=np.int64)
    for phase in range(TABLE_PHASES):
        for tap in range(taps):
            words[phase, tap] = proto_q[PHASES * tap + phase]
    return words


def response(proto, size=1 << 19):
    """Magnitude of the continuous kernel against frequency in cycles per input sample.

    The grid runs from 0 to the 64-times Nyquist, DC normalized, and linear interpolation
    between phases adds its own sinc^2 roll-off.
    """
    mag = np.abs(np.fft.rfft(proto, size)) / abs(proto.sum())
    freqs = np.arange(len(mag)) * PHASES / size
    return freqs, mag * np.sinc(freqs / PHASES) ** 2


def image_rejection_db(proto, osr, taps, atten_db=ATTEN_DB):
    """Worst attenuation over the image band, from its start to the grid Nyquist."""
    _, stop = band_edges(osr, taps, atten_db)
    freqs, mag = response(proto)
    return -20 * np.log10(np.max(mag[freqs >= stop]))


def passband_ripple_db(proto, osr, taps, atten_db=ATTEN_DB):
    edge, _ = band_edges(osr, taps, atten_db)
    freqs, mag = response(proto)
    band = mag[freqs <= edge]
    return 20 * np.log10(band.max() / band.min())


def main():
    parser = argparse.ArgumentParser(description="Resampler prototype table for one mode")
    parser.add_argument("--osr", type=int, choices=(2, 4), required=True)
    parser.add_argument("--taps", type=int, default=TABLE_TAPS)
    parser.add_argument("--out", help="table words, one 18-bit hex word per line")
    args = parser.parse_args()

    proto_q = quantize(design(args.osr, args.taps))
    words = table(proto_q, args.taps)
    edge, stop = band_edges(args.osr, args.taps)
    print(f"passband to {edge * args.osr:.3f} B, image band from {stop * args.osr:.3f} B")
    print(f"image rejection {image_rejection_db(proto_q / 2 ** COEF_FRAC, args.osr, args.taps):.1f} dB")
    print(f"passband ripple {passband_ripple_db(proto_q / 2 ** COEF_FRAC, args.osr, args.taps):.4f} dB")
    if args.out:
        with open(args.out, "w") as out:
            for value in words.reshape(-1):
                out.write(f"{int(value) & (2 ** COEF_WIDTH - 1):05x}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
