#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import benchtest  # noqa: E402


def main():
    checker = benchtest.checker(testscript.folder(), 1)
    if checker is None:
        return 1
    checker.check_packet(0, 0)
    checker.check_stats(0, 0)
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
