#!/usr/bin/env python3
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import receiver  # noqa: E402
import setting  # noqa: E402
import stimulus  # noqa: E402
import topcapture  # noqa: E402
import topscene  # noqa: E402
import toptest  # noqa: E402


def plan_on(mode, channel, seed):
    """Packet 1's decision frame and claim_end position in device frames, and the LLR gain, from
    the model on a Python capture of the same layout. The Python stream puts 1 ms more between
    packets than the bench, so its gap is shortened by that much."""
    gap_fb = setting.GAP_FB - round(1e-3 * mode.fb)
    capture = stimulus.build_scenario([mode] * setting.PACKETS, [channel] * setting.PACKETS, seed,
                                      lead_fb=setting.LEAD_FB, gap_fb=gap_fb,
                                      tail_fb=setting.TAIL_FB)
    bb = receiver.ddc(mode, capture.adc)
    found = [d for d in receiver.detect(mode, bb) if d.status == "ok"]
    if len(found) != setting.PACKETS:
        raise RuntimeError(f"the model found {len(found)} packets on the Python capture")
    results = [receiver.refined_packet(mode, bb, d, mode.hydro_mask) for d in found]
    decision = setting.decision_frame(mode, bb, found[1]) + topcapture.DEVICE_OFFSET
    position = max(setting.claim_end_positions(mode, found[1].t_pre, found[1].t_post))
    return decision, position + topcapture.DEVICE_OFFSET, toptest.choose_llr_gain(results)


def main():
    out, seed = testscript.arguments()
    case = topcapture.case_of(setting.CASE_OF_SEED, seed)
    rng = np.random.default_rng(seed + 2700)
    window, mode = topcapture.draw_mode(rng)
    channel, seeds = topscene.draw_channel(mode, rng, setting, setting.SCALE)
    decision, position, mode.llr_gain = plan_on(mode, channel, seed)
    claim_end = int(np.floor(position))

    # stop frame in baseband frames of the device
    capture_end = None
    if case == "after_reads":
        capture_end = 8 * -(-(claim_end + setting.CLAIM_SLACK) // 8)
        stop_bb = capture_end + setting.AFTER_CAPTURE_END
    else:
        stop_bb = decision + setting.AFTER_DECISION
    frame = setting.stimulus_frame(mode, stop_bb)

    key = (f"{frame} {setting.STOP_BIT} {setting.RESUME_CYCLES[case]} {setting.POLL[case]}")
    topcapture.write_bench(out, setting, mode, channel, seeds, setting.PACKETS,
                           [("capture_resume_close", key)])
    plan = {"case": case, "refine_win": window, "llr_gain": round(mode.llr_gain * 256),
            "decision": decision, "claim_end": claim_end, "position": position,
            "capture_end": capture_end, "stop_bb": stop_bb, "stop_frame": frame,
            "stop_bit": setting.STOP_BIT}
    (out / "plan.json").write_text(json.dumps(plan, indent=1) + "\n")
    print(f"case {case}, W_r {window}, packet 1 decided at frame {decision}, claim end "
          f"{claim_end} ({position:.3f} before the floor), capture off on bit {setting.STOP_BIT} "
          f"of stimulus frame {frame} (baseband frame {stop_bb}), LLR gain "
          f"{plan['llr_gain']}/256")


if __name__ == "__main__":
    main()
