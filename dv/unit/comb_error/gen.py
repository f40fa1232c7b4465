import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "comb_common"))
import combmodel  # noqa: E402


def jobs(rng):
    return [
        dict(n=128, mod="qpsk", mask=0b0001_0011, nblk=3, error_block=1),
        dict(n=128, mod="16qam", mask=0b0000_0100, nblk=2),
    ]


if __name__ == "__main__":
    combmodel.main_gen(jobs)
