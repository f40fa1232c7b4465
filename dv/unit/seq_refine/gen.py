#!/usr/bin/env python3
from fractions import Fraction as F
import math
import random
import sys

CASES = 60


WIN_MAX = 1024  # the pass's limit on the refinement window


def read_back(taps):
    """Frames the resampler reads below the position of its first output."""
    return (taps - 1) // 2


def sweep_shift(sweep, interval, ratio_base, l_nom):
    """Sweep correction in samples of a pair of peaks, sweep_delay in 1/256 samples."""
    return F(sweep, 256) * (F(interval, 256 * l_nom) - ratio_base)


def draw_frame(rng, osr):
    n_log2 = rng.randint(7, 13)
    lg = rng.randint(1, min(1000, (1 << n_log2) - 1))
    lpc = rng.randint(0, lg - 1)
    d0 = osr * lpc + rng.randint(0, 2000)
    return n_log2, lg, lpc, d0


def draw_carrier(rng):
    osr_log2 = rng.choice([1, 2])
    cic = rng.randint(1, 64)
    bw = 1.0 / (2 * cic * (1 << osr_log2))
    nco = int(rng.uniform(bw / 2, 0.45 - bw / 2) * 2**32)
    return osr_log2, cic, nco


def edge_case(rng, target, below, sweep, enable=1, scale=(-0.01, 0.01), status=0,
              offset_sign=1, refined_below=None, refined_frame=None):
    """A job whose preamble span start (target "span") or coarse block start (target "start")
    lies in the frame of the read limit or one below it. The refined block start of a pass that
    answers RefineOk lies one frame below its limit (refined_below True), exactly at it (False),
    well above it (None) or in refined_frame. Every value is kept near the middle of its frame,
    so that the quantized values of the design fall in the same frame as the exact ones. The
    sweep sign is chosen so that both peak times stay at or above zero, and a negative
    offset_sign puts the first block ahead of t_pre (d0 below OSR Lpc)."""
    while True:
        osr_log2, cic, nco = draw_carrier(rng)
        osr = 1 << osr_log2
        l_nom = rng.randint(4000, 50000)
        interval = round(256 * l_nom * (1 + rng.uniform(*scale)))
        taps = rng.randint(2, 64)
        back = read_back(taps)
        n_log2 = 7
        if offset_sign < 0:
            # the span start stays at least 10 outputs above the first block
            win = rng.randint(16, 200)
            lg, lpc = 127, 126
            d0 = osr * lpc - rng.randint(win + 10, osr * lpc)
        else:
            win = rng.randint(16, WIN_MAX)
            lg, lpc = 16, 15
            d0 = osr * lpc + rng.randint(0, back)
        offset = d0 - osr * lpc
        if sweep_shift(sweep, interval, 1, l_nom) < 0:
            sweep = -sweep
        shift = sweep_shift(sweep, interval, 1, l_nom)
        ratio = F(interval, 256 * l_nom)

        frame = back - 1 if below else back
        middle = frame + F(1, 2) + F(rng.randint(-50, 50), 256)
        if target == "span":
            pre = middle + min(win, WIN_MAX) * ratio
        else:
            pre = middle - offset * ratio
        t_pre = round(256 * (pre + shift))
        t_post = t_pre + interval

        # refined interval a little off the coarse one, as the pass would find it
        refined_interval = interval + rng.randint(-256, 256)
        refined_shift = sweep_shift(sweep, refined_interval, ratio, l_nom)
        refined_ratio = F(refined_interval, 256 * l_nom)
        if refined_frame is not None:
            refined_start = refined_frame
        elif refined_below is None:
            refined_start = back + rng.randint(8, 200)
        else:
            refined_start = back - 1 if refined_below else back
        refined_start += F(1, 2) + F(rng.randint(-50, 50), 256)
        r_pre = round(256 * (refined_start + refined_shift - offset * refined_ratio))
        r_post = r_pre + refined_interval
        if t_pre >= 0 and r_pre >= 0:
            return [t_pre, t_post, l_nom, osr_log2, n_log2, lg, lpc, d0, rng.randint(1, 4), nco,
                    cic, sweep & 0xFFFFFFFF, taps, rng.randint(64, 4096), win, enable, status,
                    r_pre, r_post]


def flags(fields):
    """Skip of the pass, coarse values kept after RefineOk, and a job that ends OVERRUN with no
    block because its first block would read below frame 0, all exactly."""
    (t_pre, t_post, l_nom, osr_log2, n_log2, lg, lpc, d0, nblk, nco, cic, sweep, taps,
     post_len, win, enable, status, r_pre, r_post) = fields
    sweep = sweep - (1 << 32) if sweep >> 31 else sweep
    back = read_back(taps)
    offset = d0 - (lpc << osr_log2)
    ratio = F(t_post - t_pre, 256 * l_nom)
    pre = F(t_pre, 256) - sweep_shift(sweep, t_post - t_pre, 1, l_nom)
    skip = enable and math.floor(pre - min(win, WIN_MAX) * ratio) < back
    coarse_low = math.floor(pre + offset * ratio) < back
    refined_ratio = F(r_post - r_pre, 256 * l_nom)
    start = (F(r_pre, 256) - sweep_shift(sweep, r_post - r_pre, ratio, l_nom)
             + offset * refined_ratio)
    low = enable and not skip and status == 0 and math.floor(start) < back
    kept = not enable or skip or status == 1 or low
    return [int(skip), int(low), int(coarse_low and kept)]


def main():
    seed = int(sys.argv[2])
    rng = random.Random(seed * 6361 + 29)
    lines = []
    for i in range(CASES):
        osr_log2, cic, nco = draw_carrier(rng)
        osr = 1 << osr_log2
        l_nom = rng.randint(4000, 768000)
        scale = [0.0, 0.01, -0.01][i % 3] if i % 4 == 0 else rng.uniform(-0.01, 0.01)
        t_pre = rng.randint(1 << 28, 1 << 47)
        t_post = t_pre + round(256 * l_nom * (1 + scale))
        sweep = 0 if i % 3 == 0 else rng.randint(-(1 << 26), 1 << 26)
        n_log2, lg, lpc, d0 = draw_frame(rng, osr)
        while d0 + osr * ((1 << n_log2) + lg) > l_nom:
            n_log2, lg, lpc, d0 = 7, 16, 4, osr * 4
        nblk = rng.randint(1, (l_nom - d0) // (osr * ((1 << n_log2) + lg)))
        taps = rng.randint(1, 64)
        post_len = rng.randint(64, 4096)
        win = rng.randint(16, 1024)
        enable = 0 if i % 6 == 5 else 1
        status = 1 if i % 6 == 4 else 0          # RefineNoPeak, else RefineOk
        # Refined peaks anywhere in the window, with a fraction, and a refined interval that
        # is exactly L_nom in some cases so that the scale is exactly zero.
        shift = round(sweep * ((t_post - t_pre) / (256 * l_nom) - 1))
        r_pre = t_pre - shift + rng.randint(-256 * win, 256 * win)
        if i % 10 == 3:
            r_post = r_pre + 256 * l_nom
        else:
            r_post = t_post - shift + rng.randint(-256 * win, 256 * win)
        fields = [t_pre, t_post, l_nom, osr_log2, n_log2, lg, lpc, d0, nblk, nco, cic,
                  sweep & 0xFFFFFFFF, taps, post_len, win, enable, status, r_pre, r_post]
        lines.append(" ".join(f"{v:x}" for v in fields + flags(fields)))

    # NEAR FRAME 0
    # Each read limit one frame below and exactly at it, without and with a sweep correction of
    # up to about 2,600 frames, at scales near zero and up to the estimator's range of 1/2 to 2.
    # The refined start also goes below frame 0 once.
    edges = []
    for sweep in (0, rng.randint(-(1 << 26), 1 << 26)):
        for below in (True, False):
            edges.append(dict(target="span", below=below, sweep=sweep))
            edges.append(dict(target="span", below=False, sweep=sweep, refined_below=below))
            edges.append(dict(target="start", below=below, sweep=sweep, enable=0))
    for below in (True, False):
        sweep = rng.randint(-(1 << 24), 1 << 24)
        edges.append(dict(target="span", below=below, sweep=sweep, scale=(0.02, 0.99)))
        edges.append(dict(target="span", below=below, sweep=sweep, scale=(-0.5, -0.02)))
        edges.append(dict(target="start", below=below, sweep=sweep, enable=0,
                          scale=(0.02, 0.99)))
        # With the pass enabled, a first block below frame 0 also puts the span there.
        edges.append(dict(target="start", below=below, sweep=sweep, scale=(0.02, 0.99)))
        # A first block ahead of t_pre can lie below frame 0 while the span does not. The pass
        # then runs, and the job ends OVERRUN when it keeps its coarse values.
        edges.append(dict(target="start", below=below, sweep=sweep, offset_sign=-1, status=1))
        edges.append(dict(target="start", below=below, sweep=sweep, offset_sign=-1,
                          refined_below=below))
    edges.append(dict(target="start", below=True, sweep=0, offset_sign=-1))
    for edge in edges:
        fields = edge_case(rng, **edge)
        lines.append(" ".join(f"{v:x}" for v in fields + flags(fields)))
    big_sweep = rng.randint(1 << 25, 1 << 26)
    fields = edge_case(rng, "span", False, big_sweep, refined_frame=-rng.randint(1, 5))
    lines.append(" ".join(f"{v:x}" for v in fields + flags(fields)))

    # REFINED INTERVAL EQUAL TO THE COARSE ONE
    # Both refined peaks one step after the corrected coarse ones, so the scale stays while the
    # times and the start move. Peaks, L_nom, sweep_delay and W_r are those of a short packet at
    # a = 0 in the Doppler scale test.
    osr_log2, cic, nco = draw_carrier(rng)
    t_pre, t_post, l_nom, sweep = 0xA854, 0x29051, 488, 1104556
    corrected = round(256 * (F(t_pre, 256) - sweep_shift(sweep, t_post - t_pre, 1, l_nom)))
    fields = [t_pre, t_post, l_nom, osr_log2, 7, 16, 4, 4 << osr_log2, 1, nco, cic, sweep,
              rng.randint(2, 64), 488, 96, 1, 0, corrected + 1, corrected + 1 + t_post - t_pre]
    lines.append(" ".join(f"{v:x}" for v in fields + flags(fields)))

    with open("cases.hex", "w") as f:
        f.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
