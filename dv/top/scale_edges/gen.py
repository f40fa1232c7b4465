#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import benchtest  # noqa: E402
import mode as modes  # noqa: E402
import topscene  # noqa: E402
import toptest  # noqa: E402

SCALE_OF_SEED = {1: 0.01, 2: -0.01}
SNR_DB = 15.0


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 1500)

    # N 512 at OSR 4 and R 1 (B 48 kHz), one block, Dp 8 (P 60, S_max 15), eight hydrophones
    mode = topscene.sv_mode(nblk=1, llr_gain=10 / 256, fc_hz=60e3, cic_ratio=1, osr=4, n=512,
                            pilot_dp=8, pre_len=256, post_len=256)

    # The plant sits on the range ends, because the cover points take a measured scale within
    # 1e-4 of them.
    scale = SCALE_OF_SEED.get(seed, float(rng.choice(list(SCALE_OF_SEED.values()))))
    plants = [toptest.steady_plant(mode, rng, scale, snr_db=SNR_DB)]
    benchtest.write(out, rng, toptest.Setup(mode, plants), 1, lead_fb=100,
                    extra=[("wait_cycles", 2_000_000)])
    print(f"scale {scale:+.4f}, L_nom {mode.l_nom}, sweep_delay {mode.sweep_delay:.2f}, "
          f"air time {mode.packet_fb / mode.fb * modes.CORE_HZ:.0f} cycles")


if __name__ == "__main__":
    main()
