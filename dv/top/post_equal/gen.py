#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import setting  # noqa: E402
import topscene  # noqa: E402

if __name__ == "__main__":
    out, seed = testscript.arguments()
    topscene.write_missing_post(out, seed, setting, setting.next_start)
