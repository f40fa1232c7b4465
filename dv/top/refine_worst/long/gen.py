#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import scene  # noqa: E402
import setting  # noqa: E402
import toprefine  # noqa: E402
import toptest  # noqa: E402

# The pass alone is about 20 M cycles on the MAC lanes, so the job gets that and the blocks.
WAIT_CYCLES = 40_000_000


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed)
    mode = setting.test_mode()
    channel = toptest.standard_plants(mode, 1, rng, scale=setting.SCALE, snr_db=setting.SNR_DB,
                                      paths=setting.PATHS)[0]
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))
    mode.llr_gain = toprefine.model_llr_gain(mode, [channel], seed, setting.LEAD_FB, setting.GAP_FB,
                                             setting.TAIL_FB)
    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, 1, setting.LEAD_FB, setting.GAP_FB,
                setting.TAIL_FB, setting.SNR_DB, extra=[("watch_job", 1), ("wait_cycles", WAIT_CYCLES)])
    (out / "gain.txt").write_text(f"{mode.llr_gain * 256:.0f}\n")

    setup = toptest.Setup(mode, [channel])
    toptest.host_config(setup, toptest.load_regs(), descriptors=1).save(out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, 1))
    print(f"ring 2^{mode.ring_log2} frames, L_nom {mode.l_nom}, packet {mode.packet_fb} samples, "
          f"references {mode.pre_len}, gaps {mode.gap}, W_r {mode.refine_win}, S_max {mode.s_max}, "
          f"sweep_delay {mode.sweep_delay:.2f}, scratch {toptest.scratch_bytes(mode)} bytes, "
          f"air time {mode.packet_fb / mode.fb * 333e6:.0f} cycles, "
          f"LLR gain {mode.llr_gain * 256:.0f}/256")
    for i, p in enumerate(channel.paths):
        print(f"path {i}: delay {p.delay * 1e6:6.1f} us, gain {abs(p.gain):.3f}, scale {p.scale:+.6f}")


if __name__ == "__main__":
    main()
