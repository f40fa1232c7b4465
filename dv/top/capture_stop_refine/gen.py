#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import setting  # noqa: E402
import toprefine  # noqa: E402
import toptest  # noqa: E402
import topscene  # noqa: E402


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 1800)
    base = toptest.short_mode()
    window = 0
    if setting.with_pass(seed):
        window = base.osr * base.lg + int(rng.integers(setting.WINDOW_ABOVE_GUARD[0],
                                                       setting.WINDOW_ABOVE_GUARD[1] + 1))
    mode = setting.test_mode(window)
    scale = setting.SCALE + rng.uniform(-2e-4, 2e-4)
    channel, seeds = topscene.draw_channel(mode, rng, setting, scale)
    mode.llr_gain = toprefine.model_llr_gain(mode, [channel], seed, setting.LEAD_FB,
                                             setting.GAP_FB, setting.TAIL_FB)

    # STATUS is watched from the middle of the packet, while it is surely open
    frames_per_sample = 2 * mode.cic_ratio
    watch = (setting.LEAD_FB + mode.l_nom // 2) * frames_per_sample
    samples = int(rng.integers(setting.STOP_SAMPLES[0], setting.STOP_SAMPLES[1] + 1))
    extra = [("capture_stop", f"{watch} {samples * frames_per_sample}"),
             ("wait_cycles", setting.WAIT_CYCLES)]
    topscene.write_stream(out, setting, mode, channel, seeds, setting.PACKETS, extra)
    (out / "stop.txt").write_text(f"{window} {mode.llr_gain * 256:.0f} {samples}\n")
    print(f"W_r {window or 'none, no pass'}, capture stopped {samples} samples after the close, "
          f"LLR gain {mode.llr_gain * 256:.0f}/256")


if __name__ == "__main__":
    main()
