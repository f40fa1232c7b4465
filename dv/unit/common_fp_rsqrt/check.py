import math
import sys

MAX_FINITE = 0x7F7FFFFF
BOUND_ULP = 1.0


def main():
    with open("vectors.txt") as f:
        vectors = [int(line, 16) for line in f if line.strip()]
    with open("results.txt") as f:
        results = [int(line, 16) for line in f if line.strip()]
    if len(results) != len(vectors):
        print(f"FAIL: {len(results)} results for {len(vectors)} inputs")
        return 1
    failures = 0
    worst = 0.0
    exact = 0
    for x, got in zip(vectors, results):
        exp = (x >> 23) & 0xFF
        if exp == 0:
            ok = got == MAX_FINITE
            error = 0.0
        else:
            value = (1.0 + (x & 0x7FFFFF) / 2.0**23) * 2.0 ** (exp - 127)
            reference = 1.0 / math.sqrt(value)
            got_exp = (got >> 23) & 0xFF
            got_value = (1.0 + (got & 0x7FFFFF) / 2.0**23) * 2.0 ** (got_exp - 127)
            error = abs(got_value - reference) / 2.0 ** (got_exp - 127 - 23)
            ok = (got >> 31) == 0 and got_exp != 0 and error <= BOUND_ULP
            exact += got_value == reference
        worst = max(worst, error)
        if not ok:
            failures += 1
            if failures <= 10:
                print(f"rsqrt({x:08x}) gave {got:08x}, error {error:.3f} ulp")
    print(f"{len(vectors)} results checked, worst error {worst:.4f} ulp, {exact} exact, {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
