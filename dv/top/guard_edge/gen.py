#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import plant    # noqa: E402
import toptest  # noqa: E402


def edge_plant(mode, rng, scale):
    """Sync path, one path Lpc ahead of it and one Lg - Lpc behind it, two inside."""
    sample = 1 / mode.bw
    delays = [0.0, -mode.lpc * sample, (mode.lg - mode.lpc) * sample,
              rng.uniform(0.2, 0.4) * mode.lg * sample, rng.uniform(0.5, 0.7) * mode.lg * sample]
    gains = [1.0, 0.45, 0.5, rng.uniform(0.3, 0.5), rng.uniform(0.3, 0.5)]
    paths = []
    for i, (delay, gain) in enumerate(zip(delays, gains)):
        paths.append(plant.Path(delay=delay, gain=gain * np.exp(2j * np.pi * rng.uniform()),
                                scale=scale + (0 if i == 0 else rng.uniform(-5e-5, 5e-5)),
                                fading_hz=0.0 if i == 0 else 1.0, fading_depth=0.0 if i == 0 else 0.2))
    return plant.Plant(paths=paths, snr_db=np.full(8, 15.0))


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed + 800)
    mode = toptest.e2e_mode()
    scale = 0.004 + rng.uniform(-2e-4, 2e-4)
    setup = toptest.Setup(mode, [edge_plant(mode, rng, scale)])
    # The scene starts with the early path, so the sync path is Lpc samples into it.
    toptest.run_model(setup, seed + 800)
    toptest.write_common(setup, out, toptest.load_regs(), descriptors=1, capture=False)
    toptest.save_expected(setup, out, {"expected_jobs": 1})
    (out / "jobs.txt").write_text("1\n")
    for i, r in enumerate(setup.results):
        delays = sorted(float(d) for d in r.cir[0][0][0])
        print(f"packet {i}: {r.status}, scale {r.scale:+.6f}, post-EQ SNR {r.post_snr_db:.1f} dB, "
              f"model delays of block 0 channel 0 {delays}")


if __name__ == "__main__":
    main()
