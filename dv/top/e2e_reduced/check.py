#!/usr/bin/env python3
import runpy
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import setting  # noqa: E402, F401

# The e2e_sv check, which imports this folder's setting
if __name__ == "__main__":
    runpy.run_path(str(Path(__file__).resolve().parents[1] / "e2e_sv" / "check.py"),
                   run_name="__main__")
