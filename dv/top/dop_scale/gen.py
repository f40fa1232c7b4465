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


def main(variant="short"):
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed)
    scale = setting.SCALE_OF_SEED.get(seed, float(rng.choice(list(setting.SCALE_OF_SEED.values()))))
    mode = setting.test_mode(variant)
    snr_db = setting.VARIANTS[variant]["snr_db"]
    channel = setting.multipath(rng, scale, mode, variant)
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))
    lead_fb = setting.VARIANTS[variant]["lead_fb"]
    mode.llr_gain = toprefine.model_llr_gain(mode, [channel], seed, lead_fb, setting.GAP_FB,
                                             setting.TAIL_FB)
    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, 1, lead_fb, setting.GAP_FB,
                setting.TAIL_FB, snr_db,
                extra=[("watch_job", 1), ("adc_level_dbfs", setting.VARIANTS[variant]["adc_level_dbfs"])])
    (out / "variant.txt").write_text(f"{variant} {mode.llr_gain * 256:.0f}\n")

    setup = toptest.Setup(mode, [channel])
    toptest.host_config(setup, toptest.load_regs(), descriptors=1).save(out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, 1))
    print(f"{variant} packet, scale {scale:+.4f}, L_nom {mode.l_nom}, sweep_delay {mode.sweep_delay:.2f}, "
          f"W_r {mode.refine_win}, LLR gain {mode.llr_gain * 256:.0f}/256")
    for i, p in enumerate(channel.paths):
        print(f"path {i}: delay {p.delay * 1e3:6.3f} ms, gain {abs(p.gain):.3f}, "
              f"fading {p.fading_hz:.1f} Hz depth {p.fading_depth:.2f}")


if __name__ == "__main__":
    main()
