#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

# Block 0 of the first job (label 0) and of the job after the abort (label 100) hold data. The
# accumulator must also move through block 1, whose reads met the error.
builddir = sys.argv[1]
case = rs_model.load_case(builddir)
expect = np.load(pathlib.Path(builddir) / "case.npz")["expect"]
dump = rs_model.read_outputs(builddir, case)
failures = rs_model.compare(case, expect, dump, [0, 100], [0, 0])
failures += rs_model.check_positions(builddir, case, [0, 1, 100], [0, 1, 0])
if 2 in dump:
    failures.append("the aborted block was reported as finished")
sys.exit(rs_model.finish(failures))
