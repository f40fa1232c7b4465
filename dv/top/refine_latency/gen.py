#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import scene  # noqa: E402
import setting  # noqa: E402
import toprefine  # noqa: E402
import toptest  # noqa: E402


def real_bclk_frame(mode):
    """ADC frame a tenth of L_nom before the postamble, from which the bench plays frames at the
    real bit clock, so that the wait for the postamble span runs at its real length."""
    return int((setting.LEAD_FB + 0.9 * mode.l_nom) * 2 * mode.cic_ratio)


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed)
    mode = setting.test_mode()
    mode.ring_log2 = setting.RING_LOG2_OF_SEED.get(seed, 17)
    channel = toptest.standard_plants(mode, 1, rng, scale=setting.SCALE, snr_db=setting.SNR_DB,
                                      paths=setting.PATHS)[0]
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))
    mode.llr_gain = toprefine.model_llr_gain(mode, [channel], seed, setting.LEAD_FB, setting.GAP_FB,
                                             setting.TAIL_FB)
    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, 1, setting.LEAD_FB, setting.GAP_FB,
                setting.TAIL_FB, setting.SNR_DB,
                extra=[("watch_job", 1), ("wait_cycles", 8_000_000)]
                + ([("real_bclk_frame", real_bclk_frame(mode))] if seed in setting.REAL_CLOCK_SEEDS
                   else []))
    (out / "gain.txt").write_text(f"{mode.llr_gain * 256:.0f}\n")

    setup = toptest.Setup(mode, [channel])
    toptest.host_config(setup, toptest.load_regs(), descriptors=1).save(out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, 1))
    print(f"ring 2^{mode.ring_log2} frames, L_nom {mode.l_nom}, references {mode.pre_len}, "
          f"W_r {mode.refine_win}, sweep_delay {mode.sweep_delay:.2f}, "
          f"air time {mode.packet_fb / mode.fb * 333e6:.0f} cycles, "
          f"LLR gain {mode.llr_gain * 256:.0f}/256")


if __name__ == "__main__":
    main()
