#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import setting  # noqa: E402
import topscene  # noqa: E402


def describe(setup):
    first, second = setup.results
    print(f"model: packet 0 closed {first.t_post - first.t_pre:.2f} samples after its "
          f"preamble, the timed-out packet opened {second.t_pre - first.t_pre:.2f} after it")


def main():
    # The equal-reference rule merges packet 1's preamble with packet 0's postamble search, so
    # packet 0 closes on it and packet 1's postamble opens a packet that times out.
    checker = topscene.missing_post_checker(testscript.folder(), setting.test_mode(), 0, describe,
                                            "packet 1 postamble")
    if checker is None:
        return 1
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
