#!/usr/bin/env python3
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE.parent / "status_errors"))
sys.path.insert(0, str(HERE.parent / "claim_edge_up"))

import claim_edge  # noqa: E402

if __name__ == "__main__":
    sys.exit(claim_edge.check(Path(sys.argv[1]), 1))
