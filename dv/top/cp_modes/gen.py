#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import benchtest  # noqa: E402
import mode as modes  # noqa: E402
import receiver  # noqa: E402
import toptest  # noqa: E402

# modulation, SNR per hydrophone and LLR gain of each seed
SETTINGS = {1: ("bpsk", 15.0, 4 / 256), 2: ("16qam", 15.0, 34 / 256), 3: ("64qam", 22.0, 25 / 256)}


def cp_mode(modulation):
    mode = modes.Mode(fc_hz=60.5e3, cic_ratio=2, osr=2, n=256, lg=32, lpc=8, nblk=2, cp_mode=True,
                      pilot_dp=4, omp_o=2, modulation=modulation, pre_len=128, post_len=128)
    mode.s_max = mode.pilot_count // 4
    modes.build_tables(mode)
    mode.sweep_delay = receiver.sweep_delay(mode)
    return mode


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 900)
    modulation, snr_db, gain = SETTINGS[(seed - 1) % 3 + 1]
    mode = cp_mode(modulation)
    mode.llr_gain = gain
    plants = toptest.standard_plants(mode, 1, rng, scale=0.004 + rng.uniform(-2e-4, 2e-4),
                                     snr_db=snr_db)
    print(f"CP {modulation} at {snr_db:.0f} dB")
    benchtest.write(out, rng, toptest.Setup(mode, plants), 1)


if __name__ == "__main__":
    main()
