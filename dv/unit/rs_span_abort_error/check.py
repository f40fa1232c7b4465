#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

# Span 0 before the abort (label 0) and again after it (label 100) must match the model.
builddir = sys.argv[1]
case = rs_model.load_case(builddir)
expect = np.load(pathlib.Path(builddir) / "case.npz")["expect"]
dump = rs_model.read_outputs(builddir, case)
failures = rs_model.compare(case, expect, dump, [0, 100], [0, 0])
if 2 in dump:
    failures.append("the aborted span was reported as finished")
sys.exit(rs_model.finish(failures))
