import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "comb_common"))
import combmodel  # noqa: E402


def jobs(rng):
    return [
        dict(n=128, mod="bpsk", mask=1 << int(rng.integers(0, 8)), nblk=2),
        dict(n=256, mod="qpsk", mask=0b0010_0101, nblk=2, stats=0),
        dict(n=128, mod="16qam", mask=0xFF, nblk=3, snap=0),
        dict(n=256, mod="64qam", mask=0xFF & ~(1 << int(rng.integers(0, 8))), nblk=2),
        dict(n=128, mod="64qam", mask=0b0100_0000, nblk=1),
    ]


if __name__ == "__main__":
    combmodel.main_gen(jobs)
