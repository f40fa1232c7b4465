import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "comb_common"))
import combmodel  # noqa: E402

# Two live channels. Channel 0 carries zero samples but the larger exponents, so it sets the
# block maxima, and channel 1 holds unit samples seven exponent steps below it, which makes its
# weighted numerator term exactly 1. The equalized symbol is then 2^(y_exp - h_exp) of channel 1,
# and 2^127 puts the reciprocal of the power sum on the largest finite float exponent.
SYMBOL_EXPONENTS = {0: 127, 1: 126, 2: 125}
H_EXP = -60
NOISE_EXP = -120


def edge_block(rng, job, blk, slot):
    b = combmodel.Block()
    n = job["n"]
    b.blk, b.slot, b.mask = blk, slot, job["mask"]
    b.sym_index = np.zeros(n, dtype=np.int64)
    b.y_re = np.zeros((combmodel.NUM_CH, n), dtype=np.int64)
    b.y_im = np.zeros_like(b.y_re)
    b.h_re = np.zeros_like(b.y_re)
    b.h_im = np.zeros_like(b.y_re)
    b.y_exp = np.zeros(combmodel.NUM_CH, dtype=np.int64)
    b.h_exp = np.full(combmodel.NUM_CH, H_EXP, dtype=np.int64)
    b.noise = np.zeros(combmodel.NUM_CH)
    b.cfo_index = int(rng.integers(-16, 16))
    b.cfo_offset = int(rng.integers(-32768, 32768))
    b.mismatch = np.zeros(combmodel.NUM_CH, dtype=np.int64)
    b.paths = rng.integers(1, 33, combmodel.NUM_CH)

    # unit samples, sign from the symbol so both LLR signs occur
    signs = np.where(rng.integers(0, 2, n) == 1, 1, -1)
    b.y_re[1] = signs
    b.h_re[1] = 1
    b.y_exp[1] = SYMBOL_EXPONENTS[blk] + H_EXP
    b.y_exp[0] = b.y_exp[1] + 7
    for c in (0, 1):
        b.noise[c] = 2.0 ** NOISE_EXP
    return b


def stable_reference(job, b):
    x, den, _ = model_reference(job, b)
    points, labels = combmodel.constellation(job["mod"])
    # Compare |p|^2 - 2 Re(x p*) instead of |x - p|^2. At |x| = 2^127 the common |x|^2 term
    # is 2^254 and a double keeps nothing of the difference between two distances.
    metric = np.abs(points[None, :]) ** 2 - 2 * np.real(x[:, None] * np.conj(points[None, :]))
    bits = combmodel.BITS[job["mod"]]
    llr = np.zeros((len(x), bits))
    for i in range(bits):
        ones = labels[:, i] == 1
        llr[:, i] = metric[:, ones].min(axis=1) - metric[:, ~ones].min(axis=1)
    gain = job["gain"] / 256.0
    return x, den, (llr * den[:, None] * gain).reshape(-1)


model_reference = combmodel.reference
combmodel.make_block = edge_block
combmodel.reference = stable_reference


def jobs(rng):
    return [dict(n=128, mod="bpsk", mask=0b0000_0011, nblk=3, gain=65535)]


if __name__ == "__main__":
    combmodel.main_gen(jobs)
