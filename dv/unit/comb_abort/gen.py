import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "comb_common"))
import combmodel  # noqa: E402


def jobs(rng):
    return [
        dict(n=256, mod="16qam", mask=0b1001_0001, nblk=3, abort_block=1,
             abort_delay=int(rng.integers(20, 500))),
        dict(n=128, mod="qpsk", mask=0b0000_0110, nblk=2),
        dict(n=128, mod="64qam", mask=0xFF, nblk=2, abort_block=0, abort_delay=int(rng.integers(0, 3))),
        dict(n=128, mod="bpsk", mask=0b1000_0000, nblk=2),
        dict(n=256, mod="qpsk", mask=0b0011_0000, nblk=2, abort_block=1,
             abort_delay=int(rng.integers(300, 600))),
        dict(n=128, mod="16qam", mask=0b0000_1000, nblk=1),
        dict(n=128, mod="bpsk", mask=0b0110_0000, nblk=3, abort_block=0, abort_delay=-3),
        dict(n=128, mod="64qam", mask=0b0000_0001, nblk=2),
    ]


if __name__ == "__main__":
    combmodel.main_gen(jobs)
