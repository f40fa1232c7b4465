import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "comb_common"))
import combmodel  # noqa: E402


# A channel of zero noise, which counts as 2^-127, or of very low noise makes den, and with it
# the LLR scale g den scale^2, so large that every LLR with a nonzero bit metric saturates.
def jobs(rng):
    return [
        dict(n=128, mod="qpsk", mask=0b0000_0011, nblk=1, edits=[(0, 0, "noise", 0.0)]),
        dict(n=128, mod="16qam", mask=0b0001_0000, nblk=1, edits=[(0, 4, "noise_pow2", -100)]),
        dict(n=128, mod="qpsk", mask=0b0100_0001, nblk=2),
    ]


if __name__ == "__main__":
    combmodel.main_gen(jobs)
