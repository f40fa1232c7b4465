import math
import sys

MAX_FINITE = 0x7F7FFFFF


def value(bits):
    sign = -1.0 if bits >> 31 else 1.0
    exp = (bits >> 23) & 0xFF
    frac = bits & 0x7FFFFF
    if exp == 0:
        return math.copysign(0.0, sign)
    return sign * (1.0 + frac / 2.0**23) * 2.0 ** (exp - 127)


def to_bits(result):
    """Round a double to 24 bits, nearest even, then flush or saturate."""
    sign = 1 if math.copysign(1.0, result) < 0 else 0
    if result == 0.0:
        return sign << 31
    mantissa, exp = math.frexp(abs(result))
    significand = round(mantissa * 2.0**24)
    if significand == 1 << 24:
        significand >>= 1
        exp += 1
    biased = exp - 1 + 127
    if biased <= 0:
        return sign << 31
    if biased >= 255:
        return (sign << 31) | MAX_FINITE
    return (sign << 31) | (biased << 23) | (significand & 0x7FFFFF)


def main():
    with open("vectors.txt") as f:
        vectors = [line.split() for line in f if line.strip()]
    with open("results.txt") as f:
        results = [int(line, 16) for line in f if line.strip()]
    if len(results) != len(vectors):
        print(f"FAIL: {len(results)} results for {len(vectors)} vectors")
        return 1
    failures = 0
    for (a_hex, b_hex, sub), got in zip(vectors, results):
        a = value(int(a_hex, 16))
        b = value(int(b_hex, 16))
        # Double rounding through binary64 is exact for a single add of binary32 operands.
        expected = to_bits(a - b if sub == "1" else a + b)
        if got != expected:
            failures += 1
            if failures <= 10:
                print(f"{a_hex} {'-' if sub == '1' else '+'} {b_hex}: got {got:08x}, expected {expected:08x}")
    print(f"{len(vectors)} sums checked bit-exact, {failures} mismatches")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
