import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "comb_common"))
import combmodel  # noqa: E402


def jobs(rng):
    return [
        dict(n=8192, mod="qpsk", mask=1 << int(rng.integers(0, 8)), nblk=1, snap=0),
        dict(n=128, mod="16qam", mask=0, nblk=2),
        dict(n=512, mod="64qam", mask=0b1000_0001, nblk=2, gain=65535),
        dict(n=256, mod="bpsk", mask=0b0001_1100, nblk=2, gain=1),
    ]


if __name__ == "__main__":
    combmodel.main_gen(jobs)
