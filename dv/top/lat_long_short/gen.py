#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import benchtest  # noqa: E402
import toptest  # noqa: E402

LONG_BLOCKS = 4
LONG_LLR_GAIN = 6 / 256
SHORT_LLR_GAIN = 15 / 256
LEAD_FB = 400


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 700)
    # Both modes share the capture chain and the resampler, so only the packet half changes.
    long_mode = toptest.worst_budget_mode(nblk=LONG_BLOCKS)
    short_mode = toptest.short_mode()
    long_mode.llr_gain = LONG_LLR_GAIN
    short_mode.llr_gain = SHORT_LLR_GAIN
    # One plant carries both packets, so its paths stay inside the short mode's guard.
    plants = toptest.standard_plants(short_mode, 1, rng, scale=0.004 + rng.uniform(-2e-4, 2e-4),
                                     snr_db=20.0, paths=5)
    setup = toptest.Setup(long_mode, plants * 2, modes=[long_mode, short_mode])
    change = benchtest.stream_frame(setup, LEAD_FB, long_mode.pre_len + 64)
    extra = [("next_mode_from", 1), ("change_frame", change), ("wait_cycles", 16_000_000)]
    regs = benchtest.write(out, rng, setup, 2, lead_fb=LEAD_FB, extra=extra)
    toptest.mode_change_config(regs, short_mode, bank=1 - toptest.HOST_BANK).save(
        out / "config_next.txt")
    for mode in setup.modes:
        print(f"{mode.nblk} blocks, air time {mode.packet_fb / mode.fb * toptest.modes.CORE_HZ:.0f} cycles")


if __name__ == "__main__":
    main()
