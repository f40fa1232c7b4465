#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import mode as modes  # noqa: E402
import receiver       # noqa: E402
import toptest        # noqa: E402

MODULATION = {1: "bpsk", 2: "16qam", 3: "64qam"}


def cp_mode(modulation):
    mode = modes.Mode(fc_hz=60.5e3, cic_ratio=2, osr=2, n=256, lg=32, lpc=8, nblk=2, cp_mode=True,
                      pilot_dp=4, omp_o=2, modulation=modulation, pre_len=128, post_len=128)
    mode.s_max = mode.pilot_count // 4
    modes.build_tables(mode)
    mode.sweep_delay = receiver.sweep_delay(mode)
    return mode


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed + 900)
    mode = cp_mode(MODULATION[(seed - 1) % 3 + 1])
    snr_db = 22.0 if mode.modulation == "64qam" else 15.0
    plants = toptest.standard_plants(mode, 1, rng, scale=0.004 + rng.uniform(-2e-4, 2e-4), snr_db=snr_db)
    setup = toptest.Setup(mode, plants)
    toptest.run_model(setup, seed + 900)
    toptest.write_common(setup, out, toptest.load_regs(), descriptors=1, capture=False)
    toptest.save_expected(setup, out, {"expected_jobs": 1})
    (out / "jobs.txt").write_text("1\n")
    for i, r in enumerate(setup.results):
        print(f"packet {i}: {r.status}, CP {mode.modulation}, scale {r.scale:+.6f}, "
              f"post-EQ SNR {r.post_snr_db:.1f} dB")


if __name__ == "__main__":
    main()
