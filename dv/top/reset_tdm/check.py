#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import benchtest  # noqa: E402


STATUS_CAPTURE_GAP = 3


def main():
    out = testscript.folder()
    lost = [int(v) for v in (out / "lost.txt").read_text().split()]
    setup = benchtest.load(out)
    extra = {"lost_frames": lost, "frames_per_sample": 2 * setup.mode.cic_ratio}
    checker = benchtest.checker(out, 2, setup=setup, extra=extra)
    if checker is None:
        return 1
    checker.check_status(0, STATUS_CAPTURE_GAP, "packet 0")
    checker.check_packet(1, 1)
    checker.check_lost_frames((0, 0), (1, 1), lost)
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
