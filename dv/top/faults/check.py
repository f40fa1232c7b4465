#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import benchtest  # noqa: E402


DEAD = 3
CLIPPING = 5
STATUS_NO_POSTAMBLE = 1


def postamble_missed(setup):
    status = setup.results[0].status if setup.results else "missing"
    return [] if status == "no_postamble" else [f"packet 0: model status {status}, not no_postamble"]


def main():
    out = testscript.folder()
    setup = benchtest.load(out)
    mask = setup.mode.hydro_mask & ~((1 << DEAD) | (1 << CLIPPING))
    checker = benchtest.checker(out, 2, setup=setup, chan_mask=mask, expect_ok={1},
                                extra={"chan_mask": mask}, scenario=postamble_missed)
    if checker is None:
        return 1
    checker.check_status(0, STATUS_NO_POSTAMBLE, "packet 0")
    checker.check_packet(1, 1, chan_mask=mask)
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
