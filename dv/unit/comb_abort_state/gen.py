import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "comb_common"))
import combmodel  # noqa: E402


def jobs(rng):
    return [
        dict(n=128, mod="qpsk", mask=0b0000_0011, nblk=2, abort_block=0, abort_state="StInfo"),
        dict(n=128, mod="16qam", mask=1 << int(rng.integers(0, 8)), nblk=1),
        dict(n=256, mod="bpsk", mask=0b1010_0000, nblk=3, abort_block=1, abort_state="StWeights"),
        dict(n=128, mod="64qam", mask=0b0001_0001, nblk=2, abort_block=1, abort_state="StFold"),
        dict(n=128, mod="qpsk", mask=0xFF, nblk=2, abort_block=0, abort_state="StNorm"),
        dict(n=128, mod="16qam", mask=0b0000_0100, nblk=2),
        dict(n=256, mod="qpsk", mask=0b0011_0000, nblk=2, abort_block=1, abort_state="StStats"),
        dict(n=128, mod="64qam", mask=0b1000_0010, nblk=2, abort_block=1, abort_state="StWait"),
        dict(n=128, mod="bpsk", mask=0b0000_1000, nblk=2, abort_block=1, abort_state="StIdle"),
        dict(n=128, mod="qpsk", mask=0b0110_0000, nblk=2),
    ]


if __name__ == "__main__":
    combmodel.main_gen(jobs)
