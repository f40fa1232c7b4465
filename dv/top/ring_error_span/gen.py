#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import receiver  # noqa: E402
import setting  # noqa: E402
import stimulus  # noqa: E402
import topscene  # noqa: E402
import toptest  # noqa: E402

SLVERR = 2


def planned_post(mode, channel, seed):
    """Job t_post and host gain from the model on the Python plant with the same paths, before
    any testbench sample exists."""
    scene = stimulus.build_scenario([mode], [channel], seed, lead_fb=setting.LEAD_FB,
                                    gap_fb=setting.GAP_FB, tail_fb=setting.TAIL_FB)
    _, results = receiver.receive(mode, scene.adc)
    found = [r for r in results if r.status == "ok"]
    if len(found) != 1:
        raise SystemExit(f"the model found {len(found)} packets on the Python plant")
    return found[0].job_t_post, toptest.choose_llr_gain(found)


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 1700)
    mode = setting.test_mode(int(rng.integers(setting.WINDOWS[0], setting.WINDOWS[1] + 1)))
    scale = setting.SCALE + rng.uniform(-2e-4, 2e-4)
    channel, seeds = topscene.draw_channel(mode, rng, setting, scale)
    t_post, mode.llr_gain = planned_post(mode, channel, seed)

    # one ring burst of the postamble span answered SLVERR
    frame = setting.error_frame(mode, t_post)
    low = toptest.RING_BASE + frame * 32
    high = low + setting.BURST_FRAMES * 32 - 1
    extra = [("watch_job", 1), ("tag_ring_errors", 1),
             ("write_error", f"{low:010x} {high:010x} {SLVERR}")]
    topscene.write_stream(out, setting, mode, channel, seeds, setting.PACKETS, extra)
    (out / "error.txt").write_text(f"{frame} {mode.refine_win} {mode.llr_gain * 256:.0f}\n")
    print(f"W_r {mode.refine_win}, planned t_post {t_post:.2f}, failed burst at frame {frame}, "
          f"LLR gain {mode.llr_gain * 256:.0f}/256")


if __name__ == "__main__":
    main()
