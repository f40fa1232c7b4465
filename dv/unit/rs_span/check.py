#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])
case = rs_model.load_case(builddir)
expect = np.load(pathlib.Path(builddir) / "case.npz")["expect"]
dump = rs_model.read_outputs(builddir, case)
if seed == 1:
    failures = rs_model.compare(case, expect, dump, [0, 1, 2])
else:
    failures = rs_model.compare(case, expect, dump, [0, 100], [0, 0])
    if 1 in dump:
        failures.append("the aborted span was reported as finished")
sys.exit(rs_model.finish(failures))
