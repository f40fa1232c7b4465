#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "cfo_common"))
import cfocase  # noqa: E402

sys.exit(cfocase.check(sys.argv[1], sys.argv[2]))
