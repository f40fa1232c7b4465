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


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed)
    mode = setting.test_mode()
    channel, seeds = topscene.draw_channel(mode, rng, setting, setting.SCALE)
    mode.llr_gain = toprefine.model_llr_gain(mode, [channel] * setting.PACKETS, seed, setting.LEAD_FB,
                                             setting.GAP_FB, setting.TAIL_FB)
    abort_after = int(setting.ABORT_SHARE * setting.pass_cycles(mode))
    topscene.write_stream(out, setting, mode, channel, seeds, setting.PACKETS,
                          [("abort_in_pass", abort_after)])
    (out / "gain.txt").write_text(f"{mode.llr_gain * 256:.0f}\n")
    print(f"W_r {mode.refine_win}, sweep_delay {mode.sweep_delay:.2f}, pass about "
          f"{setting.pass_cycles(mode)} cycles, abort {abort_after} cycles after the start, "
          f"LLR gain {mode.llr_gain * 256:.0f}/256")


if __name__ == "__main__":
    main()
