"""Start-up of the gen.py and check.py scripts. Import it ahead of NumPy."""
import os
import sys
from pathlib import Path

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")


def folder():
    """The test's build folder, the first argument of gen.py and check.py."""
    return Path(sys.argv[1])


def arguments():
    """The build folder and the seed."""
    return folder(), int(sys.argv[2])
