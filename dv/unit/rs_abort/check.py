#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

# Block 0 runs before the abort (label 0) and again as a fresh job after it (label 100).
builddir = sys.argv[1]
case = rs_model.load_case(builddir)
expect = np.load(pathlib.Path(builddir) / "case.npz")["expect"]
dump = rs_model.read_outputs(builddir, case)
failures = rs_model.compare(case, expect, dump, [0, 100], [0, 0])
failures += rs_model.check_positions(builddir, case, [0, 100], [0, 0])
if 1 in dump:
    failures.append("the aborted block was reported as finished")
sys.exit(rs_model.finish(failures))
