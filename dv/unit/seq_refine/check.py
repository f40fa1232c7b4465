#!/usr/bin/env python3
from fractions import Fraction as F
import math
import sys

HALF_LSB = F(1, 2**33)
WIN_MAX = 1024
FRAME_MASK = (1 << 48) - 1
STATUS_OVERRUN = 2


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def wrap_cycles(x):
    return abs(x - round(x))


def expected(t_pre, t_post, ratio_base, mode, span):
    """Exact scale, steps, corrected times, start and claim end from a pair of peak times.

    The times carry a sweep bias of sweep_delay (ratio - ratio_base), ratio_base being the scale
    they were measured at. Returns exact values and the bound that quantized inputs allow.
    """
    l_nom, osr, fc_fb, sweep, offset, block_len, nblk, ahead = mode
    ratio = F(t_post - t_pre, 256 * l_nom)
    a = ratio - 1
    shift = sweep * (ratio - ratio_base)
    pre = F(t_pre, 256) - shift
    post = F(t_post, 256) - shift
    start = pre + offset * ratio
    last = start + (nblk * block_len - 1) * osr * ratio
    return dict(ratio=ratio, turn_in=-(a / ratio) * fc_fb, turn_out=-a * osr * fc_fb,
                pre=pre, post=post, start=start, last=last,
                span_end=post + span * ratio if span else None)


def below(value, bound, limit):
    """Whether the frame of a quantized value within bound of the exact one is below limit, or
    None when the bound straddles a frame edge and the design may round either way."""
    low, high = math.floor(value - bound) < limit, math.floor(value + bound) < limit
    return low if low == high else None


def exact_end(got, mode, span):
    """Claim end from the record's own start, step, t_post and ratio, which the resampler steps
    through exactly: one past the frame the filter reads above the last block output, or above
    the last postamble span output if that lies later."""
    l_nom, osr, fc_fb, sweep, offset, block_len, nblk, ahead = mode
    status, ratio, rs_step, cd_in, cd_out, r_pre, r_post, rs_start, claim_end = got
    end = (((rs_start + (nblk * block_len - 1) * rs_step) >> 32) + ahead + 1) & FRAME_MASK
    if span:
        span_last = ((r_post << 24) + span * ratio) >> 32
        end = max(end, (span_last + ahead + 1) & FRAME_MASK)
    return end


def check_record(name, got, want, mode, t_bound, zero_scale, want_status=0, span=0):
    """Times and the start are read as signed, because a sweep correction can take the corrected
    t_pre below frame 0 while the first block still starts above it."""
    l_nom, osr, fc_fb, sweep, offset, block_len, nblk, ahead = mode
    status, ratio, rs_step, cd_in, cd_out, r_pre, r_post, rs_start, claim_end = got
    checks = [
        ("status", status == want_status),
        ("ratio", abs(F(ratio, 2**32) - want["ratio"]) <= HALF_LSB),
        ("rs_step", rs_step == ratio * osr),
        ("cd_step_in", wrap_cycles(F(signed(cd_in, 32), 2**32) - want["turn_in"])
         <= (fc_fb + 1) * HALF_LSB),
        ("cd_step_out", wrap_cycles(F(signed(cd_out, 32), 2**32) - want["turn_out"])
         <= (osr * fc_fb + 1) * HALF_LSB),
        ("t_pre", abs(F(signed(r_pre, 56), 256) - want["pre"]) <= t_bound),
        ("t_post", abs(F(signed(r_post, 56), 256) - want["post"]) <= t_bound),
        ("rs_start", abs(F(signed(rs_start, 80), 2**32) - want["start"])
         <= t_bound + abs(offset) * HALF_LSB),
    ]
    if zero_scale:
        checks.append(("zero scale exact", ratio == 1 << 32 and cd_in == 0 and cd_out == 0))
    bound_last = t_bound + (abs(offset) + osr * (nblk * block_len - 1)) * HALF_LSB
    lo = math.floor(want["last"] - bound_last) + ahead + 1
    hi = math.floor(want["last"] + bound_last) + ahead + 1
    if span and want["span_end"] is not None:
        bound_span = t_bound + 8192 * HALF_LSB
        lo = max(lo, math.floor(want["span_end"] - bound_span) + ahead + 1)
        hi = max(hi, math.floor(want["span_end"] + bound_span) + ahead + 1)
    checks.append(("claim_end", lo <= claim_end <= hi))
    checks.append(("claim_end exact", claim_end == exact_end(got, mode, span)))
    return [f"{name} {what} out of bound" for what, ok in checks if not ok]


def main():
    cases = [[int(v, 16) for v in line.split()] for line in open("cases.hex") if line.strip()]
    results = [[int(v, 16) for v in line.split()] for line in open("results.txt") if line.strip()]
    if len(results) != len(cases):
        print(f"expected {len(cases)} results, got {len(results)}")
        return 1
    bad = 0
    refined_count = 0
    counts = dict.fromkeys(["skipped", "at the span limit", "kept low start",
                            "at the refined start limit", "at the block start limit",
                            "ended OVERRUN at the close", "ended OVERRUN after the pass",
                            "low coarse start refined"], 0)
    for n, (c, r) in enumerate(zip(cases, results)):
        (t_pre, t_post, l_nom, osr_log2, n_log2, lg, lpc, d0, nblk, nco, cic, sweep, taps,
         post_len, win, enable, status, r_pre, r_post, skip_planned, low_planned,
         held_planned) = c
        coarse, final, requests, no_peak, blocks = r[:9], r[9:18], r[18], r[19], r[20]
        back = (taps - 1) // 2
        offset = d0 - (lpc << osr_log2)
        osr = 1 << osr_log2
        sweep = F(signed(sweep, 32), 256)
        # The filter reads floor(T/2) frames above an output, and the last postamble span
        # output lies post_len + W - 1 outputs after t_post.
        mode = (l_nom, osr, F(nco * 2 * cic, 2**32), sweep, d0 - osr * lpc, (1 << n_log2) + lg,
                nblk, taps // 2)
        span = post_len + min(win, WIN_MAX) - 1 if enable else 0

        # coarse pass: detector peaks, sweep bias of the whole scale
        want = expected(t_pre, t_post, F(1), mode, span)
        t_bound = abs(sweep) * HALF_LSB + F(1, 512)

        # A read at position p starts at frame floor(p) - floor((T - 1) / 2). The pass is
        # skipped when the preamble span, from t_pre - W ratio, would read below frame 0. A job
        # whose first block would read below frame 0 ends OVERRUN with no block, at once when it
        # cannot refine, else after a pass that leaves its coarse values. A refined start whose
        # first block would read below frame 0 keeps the coarse values.
        window = min(win, WIN_MAX)
        skip = bool(enable) and below(want["pre"] - window * want["ratio"],
                                      t_bound + window * HALF_LSB, back)
        coarse_low = below(want["start"], t_bound + abs(offset) * HALF_LSB, back)
        refined_want = expected(r_pre, r_post, want["ratio"], mode, 0)
        refined_bound = 2 * abs(sweep) * HALF_LSB + F(1, 512)
        low = (bool(enable) and skip is False and status == 0
               and below(refined_want["start"], refined_bound + abs(offset) * HALF_LSB, back))
        if skip is None or low is None or coarse_low is None:
            errors = ["case within the rounding bound of a limit"]
            print(f"case {n}: {errors[0]}")
            bad += 1
            continue
        kept = not enable or skip or status == 1 or low
        held = coarse_low and kept
        at_close = held and (not enable or skip)
        # A skipped pass reads no span, so the claim ends with the blocks.
        errors = check_record("coarse", coarse, want, mode, t_bound,
                              t_post - t_pre == 256 * l_nom, STATUS_OVERRUN if at_close else 0,
                              0 if skip else span)

        if enable and not skip:
            counts["at the span limit"] += (math.floor(want["pre"] - window * want["ratio"])
                                            == back)
        if enable and not skip and status == 0 and not low:
            counts["at the refined start limit"] += math.floor(refined_want["start"]) == back
        if not held:
            counts["at the block start limit"] += math.floor(want["start"]) == back
        counts["skipped"] += skip
        counts["kept low start"] += low
        counts["ended OVERRUN at the close"] += at_close
        counts["ended OVERRUN after the pass"] += held and not at_close
        counts["low coarse start refined"] += coarse_low and not kept

        errors += [f"{what} {got}, expected {want}" for what, got, want in (
            ("planned skip", skip_planned, int(skip)),
            ("planned low start", low_planned, int(low)),
            ("planned OVERRUN", held_planned, int(held)),
            ("pass requests", requests, int(enable and not skip)),
            ("no-peak pulses", no_peak,
             int(enable and not at_close and (skip or low or status == 1))),
            ("blocks issued", int(blocks != 0), int(not held)),
        ) if got != want]

        if not kept:
            # Refined peaks keep the bias of the scale left after the coarse pass only. The
            # coarse scale inside the design is quantized, hence twice the bound.
            refined_count += 1
            errors += check_record("refined", final, refined_want, mode, refined_bound,
                                   r_post - r_pre == 256 * l_nom)
        elif final[1:] != coarse[1:]:
            errors.append("coarse values not kept")
        elif final[0] != (STATUS_OVERRUN if held else coarse[0]):
            errors.append(f"final status {final[0]}")
        for e in errors:
            print(f"case {n}: {e}")
        bad += len(errors)
    print(f"{len(cases)} cases, {refined_count} refined, "
          + ", ".join(f"{v} {k}" for k, v in counts.items()) + f", {bad} failures")
    return 1 if bad or refined_count == 0 or 0 in counts.values() else 0


if __name__ == "__main__":
    sys.exit(main())
