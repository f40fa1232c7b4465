#!/usr/bin/env python3
import subprocess
import sys
from pathlib import Path

MODEL = Path(__file__).resolve().parents[2] / "model" / "selftest.py"

result = subprocess.run([sys.executable, str(MODEL)], check=False)
sys.exit(result.returncode)
