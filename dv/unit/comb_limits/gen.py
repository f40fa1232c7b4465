import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "comb_common"))
import combmodel  # noqa: E402

# A noise variance scaled by 2^90 or 2^100 puts a channel's weights more than 63 exponent steps
# below the block maximum, and an infinite variance has the float exponent 255.
WEIGHT_SHIFT_LIMIT = 63

make_block = combmodel.make_block


def weight_exponents(b):
    """log2 of 2^(y_exp + h_exp) / sigma^2 and of 2^(2 h_exp) / sigma^2, active channels."""
    active = [c for c in range(combmodel.NUM_CH) if (b.mask >> c) & 1]
    log_noise = np.log2(b.noise[active])
    return active, b.y_exp[active] + b.h_exp[active] - log_noise, 2 * b.h_exp[active] - log_noise


def checked_block(rng, job, blk, slot):
    """The edited block, refused unless every channel with changed noise lies beyond the limit."""
    b = make_block(rng, job, blk, slot)
    active, num, den = weight_exponents(b)
    for edit_blk, channel, field, _ in job.get("edits", ()):
        if edit_blk != blk or field == "paths":
            continue
        i = active.index(channel)
        for values in (num, den):
            if max(values) - values[i] <= WEIGHT_SHIFT_LIMIT + 1:
                raise RuntimeError(f"block {blk} channel {channel}: weight within the shift limit")
    return b


combmodel.make_block = checked_block


def jobs(rng):
    return [
        dict(n=256, mod="qpsk", mask=0b0110_1001, nblk=2,
             edits=[(0, 0, "paths", 64), (0, 5, "paths", 65535), (0, 3, "noise_pow2", 100),
                    (1, 6, "noise", np.inf), (1, 3, "paths", 1000)]),
        dict(n=128, mod="16qam", mask=0b1000_0101, nblk=2,
             edits=[(0, 2, "noise", np.inf), (1, 0, "noise_pow2", 100), (1, 2, "noise_pow2", 90)]),
        dict(n=128, mod="64qam", mask=0b0000_0010, nblk=2),
        dict(n=128, mod="bpsk", mask=0b0011_0000, nblk=1),
    ]


if __name__ == "__main__":
    combmodel.main_gen(jobs)
