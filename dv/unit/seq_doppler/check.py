#!/usr/bin/env python3
from fractions import Fraction as F
import math
import sys

HALF_LSB = F(1, 2**33)
FRAME_MASK = (1 << 48) - 1


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def wrap_cycles(x):
    """Distance of x to the nearest whole number of cycles."""
    return abs(x - round(x))


def main():
    cases = [list(map(lambda v: int(v, 16), line.split())) for line in open("cases.hex") if line.strip()]
    results = [list(map(lambda v: int(v, 16), line.split())) for line in open("results.txt") if line.strip()]
    if len(results) != len(cases):
        print(f"expected {len(cases)} results, got {len(results)}")
        return 1
    bad = 0
    worst = {}
    for n, (c, r) in enumerate(zip(cases, results)):
        t_pre, t_post, l_nom, osr_log2, n_log2, lg, lpc, d0, nblk, nco, cic, sweep, taps = c
        status, ratio, rs_step, cd_in, cd_out, r_pre, r_post, rs_start, claim_end = r
        osr = 1 << osr_log2
        sweep = F(signed(sweep, 32), 256)
        ratio_exact = F(t_post - t_pre, 256 * l_nom)
        a = ratio_exact - 1
        fc_fb = F(nco * 2 * cic, 2**32)
        turn_in = -(a / ratio_exact) * fc_fb      # carrier turn per fb sample
        turn_out = -a * osr * fc_fb               # the same turn per output sample
        pre_exact = F(t_pre, 256) - sweep * a
        post_exact = F(t_post, 256) - sweep * a
        offset = d0 - osr * lpc
        start_exact = pre_exact + offset * ratio_exact
        block_len = (1 << n_log2) + lg
        last_exact = start_exact + (nblk * block_len - 1) * osr * ratio_exact
        # the filter reads floor(T/2) frames above its last output
        ahead = taps // 2
        t_bound = abs(sweep) * HALF_LSB + F(1, 512)
        checks = [
            ("status", status == 0, 0),
            ("ratio", abs(F(ratio, 2**32) - ratio_exact) <= HALF_LSB,
             abs(F(ratio, 2**32) - ratio_exact) / HALF_LSB),
            ("rs_step bits", rs_step == ratio << osr_log2, 0),
            ("rs_step", abs(F(rs_step, 2**32) - osr * ratio_exact) <= osr * HALF_LSB, 0),
            ("cd_step_in", wrap_cycles(F(signed(cd_in, 32), 2**32) - turn_in) <= (fc_fb + 1) * HALF_LSB,
             wrap_cycles(F(signed(cd_in, 32), 2**32) - turn_in) / HALF_LSB),
            ("cd_step_out", wrap_cycles(F(signed(cd_out, 32), 2**32) - turn_out)
             <= (osr * fc_fb + 1) * HALF_LSB,
             wrap_cycles(F(signed(cd_out, 32), 2**32) - turn_out) / HALF_LSB),
            ("t_pre", abs(F(r_pre, 256) - pre_exact) <= t_bound, abs(F(r_pre, 256) - pre_exact) * 512),
            ("t_post", abs(F(r_post, 256) - post_exact) <= t_bound, 0),
            ("rs_start", abs(F(rs_start, 2**32) - start_exact) <= t_bound + abs(offset) * HALF_LSB, 0),
        ]
        if t_post - t_pre == 256 * l_nom:
            checks.append(("zero scale exact", ratio == 1 << 32 and cd_in == 0 and cd_out == 0
                           and r_pre == t_pre and r_post == t_post, 0))
        bound_last = t_bound + (abs(offset) + osr * (nblk * block_len - 1)) * HALF_LSB
        lo = math.floor(last_exact - bound_last) + ahead + 1
        hi = math.floor(last_exact + bound_last) + ahead + 1
        checks.append(("claim_end", lo <= claim_end <= hi, 0))
        # From the record's own start and step, the resampler's last block output is exact.
        last_read = ((rs_start + (nblk * block_len - 1) * rs_step) >> 32) + ahead
        checks.append(("claim_end exact", claim_end == (last_read + 1) & FRAME_MASK, 0))
        for name, ok, err in checks:
            worst[name] = max(worst.get(name, 0), float(err))
            if not ok:
                bad += 1
                print(f"case {n}: {name} out of bound")
    print("worst error in half LSBs:", {k: round(v, 3) for k, v in worst.items() if v})
    print(f"{len(cases)} cases, {bad} failures")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
