#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import setting  # noqa: E402
import topscene  # noqa: E402


def describe(setup):
    mode = setup.mode
    offset = setup.results[1].t_pre - setup.results[0].t_pre
    print(f"model: packet 1 preamble {offset:.2f} samples after packet 0's, "
          f"L_nom {mode.l_nom}, window +-{topscene.window_half(mode)}")


def main():
    # model: packet 0 times out, packet 1 is found inside its window and decodes
    checker = topscene.missing_post_checker(testscript.folder(), setting.test_mode(), 1, describe,
                                            "packet 0", timed_out_t_pre=True)
    if checker is None:
        return 1
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
