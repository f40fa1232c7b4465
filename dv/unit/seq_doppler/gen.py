#!/usr/bin/env python3
import random
import sys

CASES = 120


def main():
    seed = int(sys.argv[2])
    rng = random.Random(seed * 7919 + 17)
    lines = []
    for i in range(CASES):
        osr_log2 = rng.choice([1, 2])
        osr = 1 << osr_log2
        cic = rng.randint(1, 64)
        bw = 1.0 / (2 * cic * osr)              # B / fs
        lo, hi = bw / 2, 0.45 - bw / 2
        nco = int(rng.uniform(lo, hi) * 2**32)
        l_nom = rng.randint(1000, 768000)
        if i % 4 == 0:
            scale = [0.0, 0.01, -0.01][(i // 4) % 3]
        else:
            scale = rng.uniform(-0.01, 0.01)
        m = round(256 * l_nom * (1 + scale))
        t_pre = rng.randint(1 << 28, 1 << 48)
        t_post = t_pre + m
        sweep = 0 if i % 3 == 0 else rng.randint(-(1 << 23), 1 << 23)
        n_log2 = rng.randint(7, 13)
        lg = rng.randint(1, (1 << n_log2) - 1)
        lpc = rng.randint(0, lg - 1)
        d0 = osr * lpc + rng.randint(0, 200000)
        nblk = rng.randint(1, 2000) if i % 5 else rng.randint(1, 65535)
        taps = rng.randint(1, 64)
        fields = [t_pre, t_post, l_nom, osr_log2, n_log2, lg, lpc, d0, nblk, nco, cic,
                  sweep & 0xFFFFFFFF, taps]
        lines.append(" ".join(f"{v:x}" for v in fields))
    with open("cases.hex", "w") as f:
        f.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
