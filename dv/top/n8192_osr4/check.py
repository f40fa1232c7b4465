#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import benchtest  # noqa: E402


def main():
    checker = benchtest.checker(sys.argv[1], 1)
    if checker is None:
        return 1
    checker.check_packet(0, 0, chan_mask=0x01)
    checker.check_times([(0, 0)])
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
