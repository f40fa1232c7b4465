#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

sys.exit(rs_model.check_rerun(sys.argv[1], "the aborted block was reported as finished"))
