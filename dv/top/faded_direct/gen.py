#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import scene  # noqa: E402
import setting  # noqa: E402
import toptest  # noqa: E402


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed)
    mode = setting.test_mode()
    channel = setting.channel(mode, rng)
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))
    start, stop = setting.fade(mode, channel.paths[0].scale)
    extra = [("ramp", f"0 {start:.9e} {stop:.9e} 1.0 0.0"), ("wait_cycles", setting.WAIT_CYCLES)]
    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, 1, setting.LEAD_FB,
                setting.GAP_FB, setting.TAIL_FB, setting.SNR_DB, extra)
    setup = toptest.Setup(mode, [channel])
    toptest.host_config(setup, toptest.load_regs(), descriptors=1).save(out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, 1))
    print(f"L_nom {mode.l_nom}, W_r {mode.refine_win}, sweep_delay {mode.sweep_delay:.1f}, "
          f"direct path fades from {start * 1e3:.3f} to {stop * 1e3:.3f} ms")


if __name__ == "__main__":
    main()
