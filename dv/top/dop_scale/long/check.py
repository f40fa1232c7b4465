#!/usr/bin/env python3
import importlib.util
import sys
from pathlib import Path

# The CI test's check.py, which takes the variant from the build folder.
spec = importlib.util.spec_from_file_location("dop_scale_check", Path(__file__).resolve().parents[1] / "check.py")
short = importlib.util.module_from_spec(spec)
spec.loader.exec_module(short)

if __name__ == "__main__":
    sys.exit(short.main())
