#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))

import toptest  # noqa: E402

BLOCKS = 6


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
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
