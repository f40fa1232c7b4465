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
import toprefine  # noqa: E402
import topcapture  # noqa: E402
import toptest  # noqa: E402
import topscene  # noqa: E402


def peaks_on(mode, channel, seed, packets):
    """Peak times of the model detector's last packet on a Python capture of the channel at the
    placement SNR."""
    quiet = topcapture.placement_plant(mode, channel, setting.LEAD_FB)

    # The Python stream leaves 1 ms more between packets than the bench does.
    gap_fb = setting.GAP_FB - int(round(1e-3 * mode.fb))
    capture = stimulus.build_scenario([mode] * packets, [quiet] * packets, seed,
                                      lead_fb=setting.LEAD_FB, gap_fb=gap_fb,
                                      tail_fb=setting.TAIL_FB)
    found = [d for d in receiver.detect(mode, receiver.ddc(mode, capture.adc)) if d.status == "ok"]
    if len(found) != packets:
        raise RuntimeError(f"the model finds {len(found)} packets of {packets} on the placement "
                           f"capture")
    return found[-1].t_pre, found[-1].t_post


def main():
    out, seed = testscript.arguments()
    case = topcapture.case_of(setting.CASE_OF_SEED, seed)
    rng = np.random.default_rng(seed + 3100)
    window, mode = topcapture.draw_mode(rng)
    channel = toptest.steady_plant(mode, rng, setting.SCALE, snr_db=topcapture.SNR_DB, paths=1)
    seeds = topscene.stream_seeds(rng)

    packets = setting.packets_of(case)
    t_pre, t_post = peaks_on(mode, channel, seed, packets)
    places = setting.plan(mode, t_pre, t_post, case)
    problems = setting.placement_problems(places)
    if problems:
        raise RuntimeError("; ".join(problems))

    mode.llr_gain = toprefine.model_llr_gain(mode, [channel] * packets, seed, setting.LEAD_FB,
                                             setting.GAP_FB, setting.TAIL_FB)
    frame = setting.reset_frame(mode, places["gap"])
    topcapture.write_bench(out, setting, mode, channel, seeds, packets,
                           [("tdm_reset", f"{frame} {setting.RESET_HELD}")])
    plan = {"case": case, "packets": packets, "refine_win": window,
            "llr_gain": round(mode.llr_gain * 256), "reset_frame": frame, **places}
    (out / "plan.json").write_text(json.dumps(plan, indent=1) + "\n")
    print(f"case {case}, {packets} packets, W_r {window}, last packet at model t_pre "
          f"{t_pre:.3f} t_post {t_post:.3f}, close by frame {places['closed']}, claim end "
          f"{places['claim_end']}, gap at frame {places['gap']} (stimulus frame {frame - 1} "
          f"cut), LLR gain {plan['llr_gain']}/256")


if __name__ == "__main__":
    main()
