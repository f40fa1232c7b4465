import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "comb_common"))
import combmodel  # noqa: E402


def jobs(rng):
    return [
        dict(n=256, mod="qpsk", mask=0b0000_0001, nblk=2),
        dict(n=256, mod="64qam", mask=0b0000_0010, nblk=2),
        dict(n=256, mod="qpsk", mask=0b0100_1010, nblk=2),
        dict(n=256, mod="qpsk", mask=0xFF, nblk=2),
        dict(n=1024, mod="16qam", mask=0xFF, nblk=1, snap=0),
        dict(n=8192, mod="64qam", mask=0xFF, nblk=1, snap=0),
        dict(n=8192, mod="qpsk", mask=0b0000_0100, nblk=1, snap=0),
    ]


if __name__ == "__main__":
    combmodel.main_gen(jobs)
