import random
import sys


def pack(sign, exp, frac):
    return (sign << 31) | (exp << 23) | frac


def edge_pairs(rng):
    frac = rng.getrandbits(23)
    exp = rng.randint(1, 254)
    sign = rng.getrandbits(1)
    kind = rng.randrange(9)
    a = pack(sign, exp, frac)
    if kind == 0:     # exact cancellation
        return a, pack(sign ^ 1, exp, frac)
    if kind == 1:     # near cancellation
        return a, pack(sign ^ 1, exp, (frac + rng.randint(-3, 3)) % (1 << 23))
    if kind == 2:     # neighbouring exponents, opposite signs
        return a, pack(sign ^ 1, max(1, exp - 1), rng.getrandbits(23))
    if kind == 3:     # alignment shifts around the datapath width
        return a, pack(rng.getrandbits(1), max(1, exp - rng.randint(20, 30)), rng.getrandbits(23))
    if kind == 4:     # zeros, denormal inputs read as zero
        return pack(rng.getrandbits(1), 0, rng.getrandbits(23) * rng.getrandbits(1)), a
    if kind == 5:     # both zero
        return pack(rng.getrandbits(1), 0, 0), pack(rng.getrandbits(1), 0, 0)
    if kind == 6:     # overflow
        return pack(sign, rng.randint(253, 255), frac), pack(sign, rng.randint(253, 255), rng.getrandbits(23))
    if kind == 7:     # underflow
        return pack(sign, rng.randint(1, 3), frac), pack(sign ^ 1, rng.randint(1, 3), rng.getrandbits(23))
    return a, pack(rng.getrandbits(1), exp, rng.getrandbits(23))


def main():
    rng = random.Random(int(sys.argv[2]))
    with open("vectors.txt", "w") as out:
        for index in range(40000):
            if index % 2:
                a, b = edge_pairs(rng)
            else:
                a, b = rng.getrandbits(32), rng.getrandbits(32)
            if rng.getrandbits(1):
                a, b = b, a
            out.write(f"{a:08x} {b:08x} {rng.getrandbits(1)}\n")


if __name__ == "__main__":
    main()
