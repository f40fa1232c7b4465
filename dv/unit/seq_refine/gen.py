#!/usr/bin/env python3
import random
import sys

CASES = 60


def main():
    seed = int(sys.argv[2])
    rng = random.Random(seed * 6361 + 29)
    lines = []
    for i in range(CASES):
        osr_log2 = rng.choice([1, 2])
        osr = 1 << osr_log2
        cic = rng.randint(1, 64)
        bw = 1.0 / (2 * cic * osr)
        nco = int(rng.uniform(bw / 2, 0.45 - bw / 2) * 2**32)
        l_nom = rng.randint(4000, 768000)
        scale = [0.0, 0.01, -0.01][i % 3] if i % 4 == 0 else rng.uniform(-0.01, 0.01)
        t_pre = rng.randint(1 << 28, 1 << 47)
        t_post = t_pre + round(256 * l_nom * (1 + scale))
        sweep = 0 if i % 3 == 0 else rng.randint(-(1 << 26), 1 << 26)
        n_log2 = rng.randint(7, 13)
        lg = rng.randint(1, min(1000, (1 << n_log2) - 1))
        lpc = rng.randint(0, lg - 1)
        d0 = osr * lpc + rng.randint(0, 2000)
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
        lines.append(" ".join(f"{v:x}" for v in fields))
    with open("cases.hex", "w") as f:
        f.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
