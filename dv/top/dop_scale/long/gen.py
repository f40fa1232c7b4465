#!/usr/bin/env python3
import importlib.util
from pathlib import Path

# The CI test's gen.py with the 0.5 s packet at 5 dB.
spec = importlib.util.spec_from_file_location("dop_scale_gen", Path(__file__).resolve().parents[1] / "gen.py")
short = importlib.util.module_from_spec(spec)
spec.loader.exec_module(short)

if __name__ == "__main__":
    short.main("long")
