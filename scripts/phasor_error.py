#!/usr/bin/env python3
"""Error of OMP's phasor generator and of an 18-bit eu_cordic lane, from fixed-point models."""
import argparse
import math
import random

PHASE_BITS = 15
OUT_FRAC = 16
LSB = 2.0 ** -OUT_FRAC


def angles(rotations):
    return [int(math.atan(2.0 ** -step) / (2 * math.pi) * 2 ** 32 + 0.5) for step in range(rotations)]


def cordic_gain(rotations):
    gain = 1.0
    for step in range(rotations):
        gain *= math.sqrt(1 + 2.0 ** (-2 * step))
    return gain


def micro_rotations(x, y, z, table):
    for step, angle in enumerate(table):
        if z >= 0:
            x, y, z = x - (y >> step), y + (x >> step), z - angle
        else:
            x, y, z = x + (y >> step), y - (x >> step), z + angle
    return x, y


def quadrant_split(phase):
    quadrant = ((phase + 0x2000_0000) >> 30) & 3
    residual = (phase - (quadrant << 30)) & 0xFFFF_FFFF
    if residual >= 1 << 31:
        residual -= 1 << 32
    return quadrant, residual


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


class Generator:
    """eu_omp_phasor: two rotators, then powers of the lane step and one product per lane."""

    def __init__(self, inner_frac, step_frac, rotations):
        self.inner_frac = inner_frac
        self.step_frac = step_frac
        self.table = angles(rotations)
        self.start = int(2.0 ** inner_frac / cordic_gain(rotations) + 0.5)

    def rotate(self, phase):
        quadrant, residual = quadrant_split(phase)
        x, y = [(self.start, 0), (0, self.start), (-self.start, 0), (0, -self.start)][quadrant]
        x, y = micro_rotations(x, y, residual, self.table)
        shift = self.inner_frac - self.step_frac
        return round_shift(x, shift), round_shift(y, shift)

    def product(self, a, b, conjugate, frac):
        b_im = -b[1] if conjugate else b[1]
        shift = 2 * self.step_frac - frac
        return (round_shift(a[0] * b[0] - a[1] * b_im, shift),
                round_shift(a[0] * b_im + a[1] * b[0], shift))

    def powers(self, step):
        square = self.product(step, step, False, self.step_frac)
        return {1: step, 2: square, 3: self.product(square, step, False, self.step_frac),
                4: self.product(square, square, False, self.step_frac)}

    def lanes(self, seed_turn, step_turn, rounded=True):
        seed = self.rotate(seed_turn << (32 - PHASE_BITS))
        powers = self.powers(self.rotate(step_turn << (32 - PHASE_BITS)))
        result = []
        for lane in range(8):
            power = lane - 3
            if power == 0:
                shift = self.step_frac - OUT_FRAC
                value = (round_shift(seed[0], shift), round_shift(seed[1], shift))
                exact = complex(*seed) * 2.0 ** -self.step_frac
            else:
                factor = powers[abs(power)]
                value = self.product(seed, factor, power < 0, OUT_FRAC)
                im = -factor[1] if power < 0 else factor[1]
                exact = complex(*seed) * complex(factor[0], im) * 2.0 ** (-2 * self.step_frac)
            result.append(complex(*value) * LSB if rounded else exact)
        return result


def eu_cordic(phase, width=18):
    stages = width + 2
    guard = 4
    gain_frac = width + 1
    inverse_gain = int(2 ** gain_frac / cordic_gain(stages) + 0.5)
    quadrant, residual = quadrant_split(phase)
    x, y = [(1, 0), (0, 1), (-1, 0), (0, -1)][quadrant]
    unity = (1 << OUT_FRAC) << guard
    x, y = micro_rotations(x * unity, y * unity, residual, angles(stages))
    drop = gain_frac + guard
    return round_shift(x * inverse_gain, drop), round_shift(y * inverse_gain, drop)


def expected(turn):
    angle = 2 * math.pi * (turn % 2 ** PHASE_BITS) / 2 ** PHASE_BITS
    return complex(math.cos(angle), math.sin(angle))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--inner-frac", type=int, default=25)
    parser.add_argument("--step-frac", type=int, default=21)
    parser.add_argument("--rotations", type=int, default=24)
    parser.add_argument("--groups", type=int, default=20000, help="random groups to sample")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    generator = Generator(args.inner_frac, args.step_frac, args.rotations)
    turns = range(2 ** PHASE_BITS)

    # Rotators and eu_cordic, every phase
    rotator = max(abs(complex(*generator.rotate(turn << (32 - PHASE_BITS)))
                      * 2.0 ** -args.step_frac - expected(turn)) for turn in turns) / LSB
    cordic = [abs(complex(*eu_cordic(turn << (32 - PHASE_BITS))) * LSB - expected(turn)) / LSB
              for turn in turns]
    rounding = math.sqrt(2) * 2.0 ** -(args.step_frac + 1) / LSB
    print(f"rotator worst {rotator:.4f} LSB, one product rounding {rounding:.4f} LSB")
    print(f"lane 7 bound before output rounding {5 * rotator + 3 * rounding:.4f} LSB, "
          f"with it {5 * rotator + 3 * rounding + math.sqrt(0.5):.4f} LSB")
    print(f"eu_cordic width 18 worst {max(cordic):.4f} LSB, "
          f"rms {math.sqrt(sum(e * e for e in cordic) / len(cordic)):.4f} LSB")

    # Lanes, random groups
    rng = random.Random(args.seed)
    inner = [0.0] * 8
    worst = 0.0
    total = 0.0
    for _ in range(args.groups):
        seed_turn = rng.randrange(2 ** PHASE_BITS)
        step_turn = rng.randrange(2 ** PHASE_BITS)
        exact = generator.lanes(seed_turn, step_turn, rounded=False)
        out = generator.lanes(seed_turn, step_turn)
        for lane in range(8):
            truth = expected(seed_turn + (lane - 3) * step_turn)
            inner[lane] = max(inner[lane], abs(exact[lane] - truth) / LSB)
            error = abs(out[lane] - truth) / LSB
            worst = max(worst, error)
            total += error * error
    print("worst before output rounding by lane, LSB: "
          + " ".join(f"{value:.3f}" for value in inner))
    print(f"lanes worst {worst:.4f} LSB, rms {math.sqrt(total / (8 * args.groups)):.4f} LSB")


if __name__ == "__main__":
    main()
