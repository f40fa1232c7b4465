#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import benchtest  # noqa: E402

if __name__ == "__main__":
    sys.exit(benchtest.check_packets(testscript.folder(), 1, times=True, chan_mask=0x01))
