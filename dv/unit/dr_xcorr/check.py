#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

# Bound on every power: ABS_FRACTION of the largest exact power of the same channel, plus
# REL_BOUND of the power itself, plus 1 because values below 1 may be given as zero. Each of
# the three transforms keeps 18-bit block floating point (about 80 dB of SNR against its
# largest output), and the stored spectrum and the product add one rounding each at a similar
# level. An amplitude error near 2^-12 of the largest correlation therefore gives a power
# error near 2^-11 of the largest power, so 2^-10 leaves a factor of two. The relative term
# covers the 24-bit truncated mantissa and rounding at the peak itself. Taking the channel's
# own largest power instead of the span's keeps the bound tight for weak channels.
ABS_FRACTION = 2.0 ** -10
REL_BOUND = 1e-3
CYCLE_TARGET = 350_000


def exact_powers(tables, spans, index, cmd):
    length, win, mask, post, bank = cmd["len"], cmd["win"], cmd["mask"], cmd["post"], cmd["bank"]
    ref_re = tables[post, bank, :length, 0].astype(np.int64)
    ref_im = tables[post, bank, :length, 1].astype(np.int64)
    powers = {}
    for channel in range(8):
        if not mask >> channel & 1:
            continue
        y_re = spans[f"{index}_{channel}_re"]
        y_im = spans[f"{index}_{channel}_im"]
        # c(l) = sum over k of y(W + l + k) conj(r(k)), exact in 64-bit integers
        c_re = np.correlate(y_re, ref_re, "valid") + np.correlate(y_im, ref_im, "valid")
        c_im = np.correlate(y_im, ref_re, "valid") - np.correlate(y_re, ref_im, "valid")
        assert len(c_re) == 2 * win + 1
        powers[channel] = c_re.astype(float) ** 2 + c_im.astype(float) ** 2
    return powers


def main():
    out = pathlib.Path(sys.argv[1])
    tables = np.load(out / "tables.npy")
    spans = np.load(out / "spans.npz")
    lines = (out / "case.txt").read_text().split("\n")
    count = int(lines[0])
    cmds = []
    for line in lines[1:1 + count]:
        f = line.split()
        cmds.append(dict(len=int(f[0]), win=int(f[1]), log2n=int(f[2]), mask=int(f[3]),
                         post=int(f[4]), bank=int(f[5]), abort=int(f[10]) != 0,
                         error=int(f[12], 16) != 0))

    got = {i: [] for i in range(count)}
    done = {i: [] for i in range(count)}
    aborted = set()
    for line in (out / "result.txt").read_text().splitlines():
        f = line.split()
        if f[0] == "P":
            got[int(f[1])].append(tuple(int(v) for v in f[2:]))
        elif f[0] == "D":
            done[int(f[1])].append((int(f[2]), int(f[3]), int(f[4])))
        elif f[0] == "A":
            aborted.add(int(f[1]))
        else:
            print(f"unparsed result line: {line}")
            return 1

    failures = 0
    worst = 0.0
    for index, cmd in enumerate(cmds):
        if len(done[index]) != 1:
            print(f"command {index}: {len(done[index])} done pulses")
            failures += 1
            continue
        error, cycles, after_ready = done[index][0]
        if error != int(cmd["error"]):
            print(f"command {index}: error {error}, expected {int(cmd['error'])}")
            failures += 1

        powers = exact_powers(tables, spans, index, cmd)
        channels = sorted(powers)
        expected = [(c, lag) for c in channels for lag in range(2 * cmd["win"] + 1)]
        complete = not cmd["abort"] and not cmd["error"]
        if complete and len(got[index]) != len(expected):
            print(f"command {index}: {len(got[index])} powers, expected {len(expected)}")
            failures += 1
        if len(got[index]) > len(expected):
            print(f"command {index}: more powers than lags")
            failures += 1
            continue

        bad = 0
        for (channel, lag), (out_lag, first, last, exp, mant) in zip(expected, got[index]):
            want_first = int(channel == channels[0])
            want_last = int(channel == channels[-1] and lag == 2 * cmd["win"])
            if (out_lag, first, last) != (lag, want_first, want_last):
                if bad < 5:
                    print(f"command {index} channel {channel} lag {lag}: got lag {out_lag} "
                          f"first {first} last {last}, expected first {want_first} last "
                          f"{want_last}")
                bad += 1
                continue
            if exp == 127:
                value = 0.0
            else:
                if not mant >> 23 & 1 or mant >> 24:
                    print(f"command {index} channel {channel} lag {lag}: mantissa {mant:x}")
                    bad += 1
                    continue
                value = mant * 2.0 ** (exp - 23)
            exact = powers[channel][lag]
            largest = powers[channel].max()
            bound = ABS_FRACTION * largest + REL_BOUND * exact + 1.0
            if largest > 0:
                worst = max(worst, abs(value - exact) / largest)
            if abs(value - exact) > bound:
                if bad < 5:
                    print(f"command {index} channel {channel} lag {lag}: power {value:.6g}, "
                          f"exact {exact:.6g}, error {abs(value - exact) / max(largest, 1):.3g} "
                          f"of the largest")
                bad += 1
        if bad:
            print(f"command {index}: {bad} bad powers")
            failures += 1

        size = (cmd["len"], cmd["win"], bin(cmd["mask"]).count("1"))
        print(f"command {index}: L {cmd['len']} W {cmd['win']} Nf {1 << cmd['log2n']} "
              f"channels {size[2]}: {len(got[index])} powers, {cycles} cycles, {after_ready} "
              f"after span ready")
        if complete and size == (4096, 1024, 8):
            print(f"largest case: {after_ready} cycles after span ready "
                  f"(target {CYCLE_TARGET})")
            if after_ready > CYCLE_TARGET:
                print("largest case over the cycle target")
                failures += 1

    print(f"largest power error {worst:.3g} of the channel's largest power "
          f"(bound {ABS_FRACTION:.3g} plus {REL_BOUND:g} relative plus 1)")
    if failures:
        print(f"FAILED: {failures} commands")
        return 1
    print("all powers within bound")
    return 0


if __name__ == "__main__":
    sys.exit(main())
