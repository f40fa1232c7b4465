import random
import sys


def pack(sign, exp, frac):
    return (sign << 31) | (exp << 23) | frac


def main():
    rng = random.Random(int(sys.argv[2]))
    with open("vectors.txt", "w") as out:
        for index in range(40000):
            kind = index % 8
            if kind == 0:     # zero and denormal inputs
                x = pack(rng.getrandbits(1), 0, rng.getrandbits(23) * rng.getrandbits(1))
            elif kind == 1:   # powers of two, exact results at even exponents
                x = pack(0, rng.randint(1, 255), 0)
            elif kind == 2:   # exponent range ends
                x = pack(rng.getrandbits(1), rng.choice([1, 2, 253, 254, 255]), rng.getrandbits(23))
            elif kind == 3:   # mantissas next to the octave and table-bin edges
                frac = (rng.getrandbits(7) << 16) + rng.choice([0, 1, 0xFFFF, 0xFFFE])
                x = pack(0, rng.randint(1, 254), frac & 0x7FFFFF)
            elif kind == 4:   # negative inputs read as their magnitude
                x = pack(1, rng.randint(1, 254), rng.getrandbits(23))
            else:
                x = pack(0, rng.randint(1, 254), rng.getrandbits(23))
            out.write(f"{x:08x}\n")


if __name__ == "__main__":
    main()
