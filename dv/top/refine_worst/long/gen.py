#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import setting  # noqa: E402
import toprefine  # noqa: E402
import topscene  # noqa: E402
import toptest  # noqa: E402

# The pass alone is about 20 M cycles on the MAC lanes, so the job gets that and the blocks.
WAIT_CYCLES = 40_000_000


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed)
    mode = setting.test_mode()
    channel, seeds = topscene.draw_channel(mode, rng, setting, setting.SCALE)
    mode.llr_gain = toprefine.model_llr_gain(mode, [channel], seed, setting.LEAD_FB, setting.GAP_FB,
                                             setting.TAIL_FB)
    topscene.write_stream(out, setting, mode, channel, seeds, 1,
                          [("watch_job", 1), ("wait_cycles", WAIT_CYCLES)])
    (out / "gain.txt").write_text(f"{mode.llr_gain * 256:.0f}\n")
    print(f"ring 2^{mode.ring_log2} frames, L_nom {mode.l_nom}, packet {mode.packet_fb} samples, "
          f"references {mode.pre_len}, gaps {mode.gap}, W_r {mode.refine_win}, S_max {mode.s_max}, "
          f"sweep_delay {mode.sweep_delay:.2f}, scratch {toptest.scratch_bytes(mode)} bytes, "
          f"air time {mode.packet_fb / mode.fb * 333e6:.0f} cycles, "
          f"LLR gain {mode.llr_gain * 256:.0f}/256")
    for i, p in enumerate(channel.paths):
        print(f"path {i}: delay {p.delay * 1e6:6.1f} us, gain {abs(p.gain):.3f}, scale {p.scale:+.6f}")


if __name__ == "__main__":
    main()
