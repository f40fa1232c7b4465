#!/usr/bin/env python3
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import receiver  # noqa: E402
import scene  # noqa: E402
import setting  # noqa: E402
import stimulus  # noqa: E402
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
    decision = setting.decision_frame(mode, bb, found[1]) + setting.DEVICE_OFFSET
    position = max(setting.claim_end_positions(mode, found[1].t_pre, found[1].t_post))
    return decision, position + setting.DEVICE_OFFSET, toptest.choose_llr_gain(results)


def main():
    out, seed = testscript.arguments()
    case = setting.case_of(seed)
    rng = np.random.default_rng(seed + 2700)
    window = int(rng.integers(setting.WINDOW[0], setting.WINDOW[1] + 1))
    mode = setting.test_mode(window)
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
    extra = [("pinned", 1), ("bit_period_ps", setting.BIT_PERIOD_PS),
             ("capture_resume_close", key), ("wait_cycles", setting.WAIT_CYCLES)]
    scene.write(out / "scene.txt", *seeds, channel, setting.PACKETS, setting.LEAD_FB,
                setting.GAP_FB, setting.TAIL_FB, setting.SNR_DB, extra)
    setup = toptest.Setup(mode, [channel] * setting.PACKETS)
    toptest.host_config(setup, toptest.load_regs(), descriptors=setting.PACKETS,
                        capture=False).save(out / "config.txt")
    (out / "grid.txt").write_text(f"{2 * mode.cic_ratio}\n")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, setting.PACKETS))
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
