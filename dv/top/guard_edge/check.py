#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from topcheck import Checker  # noqa: E402


def main():
    checker = Checker(sys.argv[1])
    if checker.meta["packets"][0]["status"] != "ok":
        checker.fail("the model missed the packet, the scenario is broken")
    else:
        checker.check_packet(0, 0)
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
