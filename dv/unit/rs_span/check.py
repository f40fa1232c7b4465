#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])
case, data, dump = rs_model.load_run(builddir)
expect = data["expect"]
if seed == 1:
    failures = rs_model.compare(case, expect, dump, [0, 1, 2])
else:
    failures = rs_model.compare(case, expect, dump, [0, 100], [0, 0])
    if 1 in dump:
        failures.append("the aborted span was reported as finished")
sys.exit(rs_model.finish(failures))
