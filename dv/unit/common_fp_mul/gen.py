import random
import sys


def pack(sign, exp, frac):
    return (sign << 31) | (exp << 23) | frac


def edge_pair(rng):
    kind = rng.randrange(7)
    sign_a, sign_b = rng.getrandbits(1), rng.getrandbits(1)
    frac_a, frac_b = rng.getrandbits(23), rng.getrandbits(23)
    if kind == 0:     # zeros, denormal inputs read as zero
        return pack(sign_a, 0, frac_a * rng.getrandbits(1)), pack(sign_b, rng.randint(0, 255), frac_b)
    if kind == 1:     # overflow boundary
        exp_a = rng.randint(190, 255)
        return pack(sign_a, exp_a, frac_a), pack(sign_b, rng.randint(max(1, 380 - exp_a), 255), frac_b)
    if kind == 2:     # underflow boundary, exponent sum near 127
        exp_a = rng.randint(1, 126)
        return pack(sign_a, exp_a, frac_a), pack(sign_b, max(1, 127 - exp_a + rng.randint(-2, 2)), frac_b)
    if kind == 3:     # rounding carries into the exponent
        return pack(sign_a, rng.randint(100, 150), 0x7FFFFF - rng.randint(0, 3)), pack(sign_b, 127, rng.randint(0, 3))
    if kind == 4:     # exact powers of two
        return pack(sign_a, rng.randint(1, 254), 0), pack(sign_b, rng.randint(1, 254), frac_b)
    return pack(sign_a, rng.randint(64, 190), frac_a), pack(sign_b, rng.randint(64, 190), frac_b)


def main():
    rng = random.Random(int(sys.argv[2]))
    with open("vectors.txt", "w") as out:
        for index in range(40000):
            a, b = edge_pair(rng) if index % 2 else (rng.getrandbits(32), rng.getrandbits(32))
            out.write(f"{a:08x} {b:08x}\n")


if __name__ == "__main__":
    main()
