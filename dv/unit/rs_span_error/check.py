#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir = sys.argv[1]
case, data, dump = rs_model.load_run(builddir)
expect = data["expect"]
failures = rs_model.compare(case, expect, dump, [0, 2])
sys.exit(rs_model.finish(failures))
