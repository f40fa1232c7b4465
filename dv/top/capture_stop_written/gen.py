#!/usr/bin/env python3
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import plant  # noqa: E402
import receiver  # noqa: E402
import scene  # noqa: E402
import setting  # noqa: E402
import stimulus  # noqa: E402
import toprefine  # noqa: E402
import toptest  # noqa: E402
import topscene  # noqa: E402


def claim_end_on(mode, channel, seed):
    """Claim end position in device frames, from the model on a Python capture of the channel at
    the placement SNR. The bench's plant dilates from the start of the stream and the Python
    plant from the start of the packet, so the lead's share of each path's dilation is added to
    its delay."""
    lead_s = setting.LEAD_FB / mode.fb
    paths = [plant.Path(delay=p.delay + lead_s * p.scale, gain=p.gain, scale=p.scale,
                        fading_hz=p.fading_hz, fading_depth=p.fading_depth) for p in channel.paths]
    quiet = plant.Plant(paths=paths, snr_db=np.full(8, setting.PLACE_SNR_DB))
    capture = stimulus.build_scenario([mode], [quiet], seed, lead_fb=setting.LEAD_FB,
                                      gap_fb=setting.GAP_FB, tail_fb=setting.TAIL_FB)
    found = [d for d in receiver.detect(mode, receiver.ddc(mode, capture.adc)) if d.status == "ok"]
    span, blocks = setting.claim_end_position(mode, found[0].t_pre, found[0].t_post)
    return max(span, blocks) + setting.DEVICE_OFFSET


def shifted(channel, seconds):
    paths = [plant.Path(delay=p.delay + seconds, gain=p.gain, scale=p.scale,
                        fading_hz=p.fading_hz, fading_depth=p.fading_depth) for p in channel.paths]
    return plant.Plant(paths=paths, snr_db=channel.snr_db)


def main():
    out, seed = testscript.arguments()
    case = setting.case_of(seed)
    rng = np.random.default_rng(seed + 2600)
    window = int(rng.integers(setting.WINDOW[0], setting.WINDOW[1] + 1))
    mode = setting.test_mode(window)
    scale = setting.SCALE + rng.uniform(-2e-4, 2e-4)
    channel, seeds = topscene.draw_channel(mode, rng, setting, scale)

    # Every path moves by the same delay, so that the claim end lies half a frame past a
    # multiple of 8. A second pass takes up what the shift did to the peaks.
    for _ in range(2):
        position = claim_end_on(mode, channel, seed)
        move = (8.5 - position) % 8
        channel = shifted(channel, move / mode.fb)
    position = claim_end_on(mode, channel, seed)
    claim_end = int(np.floor(position))
    if claim_end % 8 or abs(position - claim_end - 0.5) > 0.1:
        raise RuntimeError(f"claim end placed at {position:.3f}, not half a frame past a burst")

    mode.llr_gain = toprefine.model_llr_gain(mode, [channel], seed, setting.LEAD_FB,
                                             setting.GAP_FB, setting.TAIL_FB)
    frame = setting.stop_frame(mode, claim_end, case)
    extra = [("pinned", 1), ("bit_period_ps", setting.BIT_PERIOD_PS),
             ("capture_stop_at", f"{frame} {setting.STOP_BIT} {setting.SETTLE_CYCLES}"),
             ("wait_cycles", setting.WAIT_CYCLES)]
    scene.write(out / "scene.txt", *seeds, channel, setting.PACKETS, setting.LEAD_FB,
                setting.GAP_FB, setting.TAIL_FB, setting.SNR_DB, extra)
    setup = toptest.Setup(mode, [channel])
    toptest.host_config(setup, toptest.load_regs(), descriptors=1, capture=False).save(
        out / "config.txt")
    (out / "grid.txt").write_text(f"{2 * mode.cic_ratio}\n")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, setting.PACKETS))
    plan = {"case": case, "refine_win": window, "llr_gain": round(mode.llr_gain * 256),
            "claim_end": claim_end, "position": position, "stop_frame": frame,
            "stop_bit": setting.STOP_BIT}
    (out / "plan.json").write_text(json.dumps(plan, indent=1) + "\n")
    print(f"case {case}, W_r {window}, claim end {claim_end} ({position:.3f} before the floor), "
          f"capture stopped on bit {setting.STOP_BIT} of stimulus frame {frame}, "
          f"LLR gain {plan['llr_gain']}/256")


if __name__ == "__main__":
    main()
