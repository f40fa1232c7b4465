#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import toptest  # noqa: E402

LONG_BLOCKS = 4


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed + 700)
    # Both modes share the capture chain and the resampler, so only the packet half changes.
    long_mode = toptest.worst_budget_mode(nblk=LONG_BLOCKS)
    short_mode = toptest.short_mode()
    scale = 0.004 + rng.uniform(-2e-4, 2e-4)
    plants = (toptest.standard_plants(long_mode, 1, rng, scale=scale, snr_db=20.0, paths=16)
              + toptest.standard_plants(short_mode, 1, rng, scale=scale, snr_db=20.0, paths=3))
    setup = toptest.Setup(long_mode, plants, modes=[long_mode, short_mode])
    toptest.run_model_modes(setup, seed + 700)

    regs = toptest.load_regs()
    toptest.write_common(setup, out, regs, descriptors=2, capture=False)
    toptest.mode_change_config(regs, short_mode, bank=1 - toptest.HOST_BANK).save(out / "config_next.txt")
    toptest.save_expected(setup, out, {"expected_jobs": 2})
    (out / "jobs.txt").write_text("2\n")
    (out / "change.txt").write_text(f"{toptest.frame_of(setup, 0, long_mode.pre_len + 64)}\n")
    for i, (mode, r) in enumerate(zip(setup.modes, setup.results)):
        air = mode.packet_fb / mode.fb * toptest.modes.CORE_HZ
        print(f"packet {i}: {r.status}, {mode.nblk} blocks, scale {r.scale:+.6f}, "
              f"post-EQ SNR {r.post_snr_db:.1f} dB, air time {air:.0f} cycles")


if __name__ == "__main__":
    main()
