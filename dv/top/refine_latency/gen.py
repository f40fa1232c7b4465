#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import setting  # noqa: E402
import toprefine  # noqa: E402
import topscene  # noqa: E402


def real_bclk_frame(mode):
    """ADC frame a tenth of L_nom before the postamble, from which the bench plays frames at the
    real bit clock, so that the wait for the postamble span runs at its real length."""
    return int((setting.LEAD_FB + 0.9 * mode.l_nom) * 2 * mode.cic_ratio)


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed)
    mode = setting.test_mode()
    mode.ring_log2 = setting.RING_LOG2_OF_SEED.get(seed, 17)
    channel, seeds = topscene.draw_channel(mode, rng, setting, setting.SCALE)
    mode.llr_gain = toprefine.model_llr_gain(mode, [channel], seed, setting.LEAD_FB, setting.GAP_FB,
                                             setting.TAIL_FB)
    extra = [("watch_job", 1), ("wait_cycles", 8_000_000)]
    if seed in setting.REAL_CLOCK_SEEDS:
        extra.append(("real_bclk_frame", real_bclk_frame(mode)))
    topscene.write_stream(out, setting, mode, channel, seeds, 1, extra)
    (out / "gain.txt").write_text(f"{mode.llr_gain * 256:.0f}\n")
    print(f"ring 2^{mode.ring_log2} frames, L_nom {mode.l_nom}, references {mode.pre_len}, "
          f"W_r {mode.refine_win}, sweep_delay {mode.sweep_delay:.2f}, "
          f"air time {mode.packet_fb / mode.fb * 333e6:.0f} cycles, "
          f"LLR gain {mode.llr_gain * 256:.0f}/256")


if __name__ == "__main__":
    main()
