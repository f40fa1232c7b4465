#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

# Blocks 1 and 2 carry errors, so only blocks 0 and 3 hold data; the accumulator must move
# through all four.
builddir = sys.argv[1]
case, data, dump = rs_model.load_run(builddir)
expect = data["expect"]
failures = rs_model.compare(case, expect, dump, [0, 3])
failures += rs_model.check_positions(builddir, case, [0, 1, 2, 3])
sys.exit(rs_model.finish(failures))
