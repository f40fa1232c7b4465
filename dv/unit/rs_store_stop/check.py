#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import store_stop  # noqa: E402

sys.exit(store_stop.check(sys.argv[1]))
