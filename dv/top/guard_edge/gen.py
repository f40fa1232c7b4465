#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import benchtest  # noqa: E402
import plant  # noqa: E402
import toptest  # noqa: E402

LLR_GAIN = 11 / 256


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
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 800)
    mode = toptest.e2e_mode()
    mode.llr_gain = LLR_GAIN
    scale = 0.004 + rng.uniform(-2e-4, 2e-4)
    # The early path arrives first, so the sync path lies Lpc samples into the packet.
    setup = toptest.Setup(mode, [edge_plant(mode, rng, scale)])
    benchtest.write(out, rng, setup, 1)


if __name__ == "__main__":
    main()
