#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE.parent / "status_errors"))
sys.path.insert(0, str(HERE.parent / "claim_edge_up"))

import claim_edge  # noqa: E402

if __name__ == "__main__":
    sys.exit(claim_edge.check(Path(sys.argv[1]), -1))
