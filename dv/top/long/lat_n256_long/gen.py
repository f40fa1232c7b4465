#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import toptest  # noqa: E402

BLOCKS = 6


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 600)
    mode = toptest.worst_budget_mode(nblk=BLOCKS)
    plants = toptest.standard_plants(mode, 1, rng, scale=0.004 + rng.uniform(-2e-4, 2e-4),
                                     snr_db=20.0, paths=16)
    setup = toptest.Setup(mode, plants)
    toptest.run_model(setup, seed + 600, lead_fb=100)
    toptest.write_common(setup, out, toptest.load_regs(), descriptors=1, capture=False)
    toptest.save_expected(setup, out, {"expected_jobs": 1})
    (out / "jobs.txt").write_text("1\n")
    air = mode.packet_fb / mode.fb * toptest.modes.CORE_HZ
    for i, r in enumerate(setup.results):
        print(f"packet {i}: {r.status}, scale {r.scale:+.6f}, post-EQ SNR {r.post_snr_db:.1f} dB, "
              f"air time {air:.0f} cycles")


if __name__ == "__main__":
    main()
