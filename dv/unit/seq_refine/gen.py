#!/usr/bin/env python3
from fractions import Fraction as F
import math
import random
import sys

CASES = 60


def span_floor(taps, win):
    """Lowest corrected t_pre frame that keeps the pass: W_r + ceil(W_r/64) + Taps/2 + 1."""
    return win + -(-win // 64) + taps // 2 + 1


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


def edge_case(rng, rule, below, sweep, corrected_frame=None):
    """A job whose corrected t_pre (rule 1) or refined rs_start (rule 2) lies in the frame at the
    limit or one below it, or for rule 2 at corrected_frame. The value is kept near the middle of
    the frame, so that the quantized values of the design fall in the same frame as the exact
    ones. The sweep sign is chosen so that both peak times stay at or above zero."""
    while True:
        osr_log2, cic, nco = draw_carrier(rng)
        osr = 1 << osr_log2
        l_nom = rng.randint(4000, 50000 if corrected_frame is not None else 200000)
        interval = round(256 * l_nom * (1 + rng.uniform(-0.01, 0.01)))
        taps = rng.randint(2, 64)
        win = rng.randint(16, 1024)
        n_log2, lg, lpc = 7, 16, 4
        # The refined t_pre of a rule 2 case at the limit stays above frame 0.
        d0 = osr * lpc
        if rule == 2 and corrected_frame is None:
            d0 += rng.randint(0, max(0, taps // 2 - 2))
        offset = d0 - osr * lpc
        if sweep_shift(sweep, interval, 1, l_nom) < 0:
            sweep = -sweep
        shift = sweep_shift(sweep, interval, 1, l_nom)

        floor = span_floor(taps, win)
        if rule == 1:
            frame = floor - 1 if below else floor
        else:
            frame = floor + rng.randint(0, 200)
        t_pre = round(256 * (frame + F(1, 2) + F(rng.randint(-50, 50), 256) + shift))
        t_post = t_pre + interval

        # refined interval a little off the coarse one, as the pass would find it
        ratio = F(interval, 256 * l_nom)
        if rule == 1:
            refined_interval = interval + rng.randint(-256, 256)
        else:
            refined_interval = interval + (1 if sweep >= 0 else -1) * rng.randint(32, 64) * 256
        refined_shift = sweep_shift(sweep, refined_interval, ratio, l_nom)
        refined_ratio = F(refined_interval, 256 * l_nom)
        if rule == 2:
            start = taps // 2 - 1 if below else taps // 2
            if corrected_frame is not None:
                start = corrected_frame
            r_pre = round(256 * (start + F(1, 2) + F(rng.randint(-50, 50), 256) + refined_shift
                                 - offset * refined_ratio))
        else:
            r_pre = round(256 * (frame + F(1, 2) + refined_shift)) + rng.randint(-512, 512)
        r_post = r_pre + refined_interval
        if t_pre >= 0 and r_pre >= 0:
            return [t_pre, t_post, l_nom, osr_log2, n_log2, lg, lpc, d0, rng.randint(1, 4), nco,
                    cic, sweep & 0xFFFFFFFF, taps, rng.randint(64, 4096), win, 1, 0, r_pre, r_post]


def flags(fields):
    """Skip of the pass (rule 1) and coarse values kept after RefineOk (rule 2), exactly."""
    (t_pre, t_post, l_nom, osr_log2, n_log2, lg, lpc, d0, nblk, nco, cic, sweep, taps,
     post_len, win, enable, status, r_pre, r_post) = fields
    sweep = sweep - (1 << 32) if sweep >> 31 else sweep
    shift = sweep_shift(sweep, t_post - t_pre, 1, l_nom)
    skip = enable and math.floor(F(t_pre, 256) - shift) < span_floor(taps, win)
    ratio = F(t_post - t_pre, 256 * l_nom)
    refined_ratio = F(r_post - r_pre, 256 * l_nom)
    start = (F(r_pre, 256) - sweep_shift(sweep, r_post - r_pre, ratio, l_nom)
             + (d0 - (lpc << osr_log2)) * refined_ratio)
    low = enable and not skip and status == 0 and math.floor(start) < taps // 2
    return [int(skip), int(low)]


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
    # Both rules one frame below the limit and exactly at it, without and with a sweep
    # correction of up to about 2,600 frames. The refined start also goes below frame 0 once.
    for rule in (1, 2):
        for sweep in (0, rng.randint(-(1 << 26), 1 << 26)):
            for below in (True, False):
                fields = edge_case(rng, rule, below, sweep)
                lines.append(" ".join(f"{v:x}" for v in fields + flags(fields)))
    big_sweep = rng.randint(1 << 25, 1 << 26)
    fields = edge_case(rng, 2, True, big_sweep, corrected_frame=-rng.randint(1, 5))
    lines.append(" ".join(f"{v:x}" for v in fields + flags(fields)))

    with open("cases.hex", "w") as f:
        f.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
