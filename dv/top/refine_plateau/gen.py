#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import scene  # noqa: E402
import setting  # noqa: E402
import toprefine  # noqa: E402
import toptest  # noqa: E402


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 4700)
    mode = setting.test_mode()
    channel = setting.channel(rng)
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))
    mode.llr_gain = toprefine.model_llr_gain(mode, [channel], seed, setting.LEAD_FB,
                                             setting.GAP_FB, setting.TAIL_FB)
    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, 1, setting.LEAD_FB,
                setting.GAP_FB, setting.TAIL_FB, setting.SNR_DB, extra=[("watch_job", 1)])
    (out / "gain.txt").write_text(f"{mode.llr_gain * 256:.0f}\n")

    # descriptor posted ahead of the packet
    setup = toptest.Setup(mode, [channel])
    toptest.host_config(setup, toptest.load_regs(), descriptors=1).save(out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, 1))
    print(f"scale {setting.SCALE:+.4f}, W_r {mode.refine_win}, L_nom {mode.l_nom}, "
          f"D0 {mode.d0}, sweep_delay {mode.sweep_delay:.2f}, "
          f"LLR gain {mode.llr_gain * 256:.0f}/256")


if __name__ == "__main__":
    main()
