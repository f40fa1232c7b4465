#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import mode as modes  # noqa: E402
import receiver       # noqa: E402
import toptest        # noqa: E402


def large_mode():
    """N 8,192, Dp 4, P 2,048, O 4 and S 32 at B 96 kHz, the first row of the block budget, with
    the stop threshold as low as the register holds so every channel takes S_max atoms."""
    mode = modes.Mode(fc_hz=60e3, cic_ratio=1, osr=2, n=8192, lg=64, lpc=8, nblk=1, edge_nulls=0,
                      pilot_dp=4, omp_o=4, omp_eta=1 / 256, modulation="qpsk", pre_len=128,
                      post_len=128, ring_log2=16)
    mode.s_max = min(32, mode.pilot_count // 4)
    modes.build_tables(mode)
    mode.sweep_delay = receiver.sweep_delay(mode)
    return mode


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 1200)
    mode = large_mode()
    plants = toptest.standard_plants(mode, 1, rng, scale=0.004 + rng.uniform(-2e-4, 2e-4))
    setup = toptest.Setup(mode, plants)
    toptest.run_model(setup, seed + 1200)
    toptest.write_common(setup, out, toptest.load_regs(), descriptors=1, capture=False)
    toptest.save_expected(setup, out, {"expected_jobs": 1})
    (out / "jobs.txt").write_text("1\n")
    air = mode.packet_fb / mode.fb * modes.CORE_HZ
    for i, r in enumerate(setup.results):
        print(f"packet {i}: {r.status}, scale {r.scale:+.6f}, post-EQ SNR {r.post_snr_db:.1f} dB, "
              f"air time {air:.0f} cycles")


if __name__ == "__main__":
    main()
