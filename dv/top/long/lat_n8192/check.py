#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))

import testscript  # noqa: E402
from topcheck import Checker  # noqa: E402


def main():
    checker = Checker(testscript.folder())
    if checker.meta["packets"][0]["status"] != "ok":
        checker.fail("the model missed the packet, the scenario is broken")
    else:
        checker.check_packet(0, 0)
        checker.check_times([(0, 0)])
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
