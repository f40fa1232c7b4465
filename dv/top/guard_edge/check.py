#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import benchtest  # noqa: E402


def model_delays(setup):
    delays = sorted(float(d) for d in setup.results[0].cir[0][0][0])
    print(f"model delays of block 0 channel 0: {delays}")
    return []


if __name__ == "__main__":
    sys.exit(benchtest.check_packets(testscript.folder(), 1, scenario=model_delays))
