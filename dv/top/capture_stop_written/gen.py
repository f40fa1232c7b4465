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
import setting  # noqa: E402
import stimulus  # noqa: E402
import toprefine  # noqa: E402
import topcapture  # noqa: E402
import toptest  # noqa: E402
import topscene  # noqa: E402


def claim_end_on(mode, channel, seed):
    """Claim end positions and read end in device frames (setting.claim_ends), from the model on
    a Python capture of the channel at the placement SNR."""
    quiet = topcapture.placement_plant(mode, channel, setting.LEAD_FB)
    capture = stimulus.build_scenario([mode], [quiet], seed, lead_fb=setting.LEAD_FB,
                                      gap_fb=setting.GAP_FB, tail_fb=setting.TAIL_FB)
    found = [d for d in receiver.detect(mode, receiver.ddc(mode, capture.adc)) if d.status == "ok"]
    return setting.claim_ends(mode, found[0].t_pre, found[0].t_post)


def shifted(channel, seconds):
    paths = [plant.Path(delay=p.delay + seconds, gain=p.gain, scale=p.scale,
                        fading_hz=p.fading_hz, fading_depth=p.fading_depth) for p in channel.paths]
    return plant.Plant(paths=paths, snr_db=channel.snr_db)


def place(mode, channel, seed, case):
    """Moves every path by one delay so that the claim end of setting.PLACED_ON lies half a frame
    past a frame index of setting.RESIDUE modulo 8. A second pass takes up what the shift did to
    the peaks. Returns the channel and the positions of both formulas.

    The stop cases place the exact claim end, on a multiple of 8, and one past it for the job
    that needs a held frame. The quick resume and the held burst past the reads place the padded
    claim end (margin ceil(rs_taps / 2) + 4, span L_post + W_r + 4) on a multiple of 8, which puts
    the exact claim end nine frames below it. The quick resume then falls while the frame that
    completes the burst below the padded end is still in the DDC, and the held burst lies
    between the two ends."""
    formula = setting.PLACED_ON[case]
    for _ in range(2):
        positions, _ = claim_end_on(mode, channel, seed)
        move = (setting.RESIDUE[case] + 0.5 - positions[formula]) % 8
        channel = shifted(channel, move / mode.fb)
    positions, end = claim_end_on(mode, channel, seed)
    claim_end = int(np.floor(positions[formula]))
    if claim_end % 8 != setting.RESIDUE[case] or abs(positions[formula] - claim_end - 0.5) > 0.1:
        raise RuntimeError(f"claim end placed at {positions[formula]:.3f}, not half a frame past "
                           f"a frame of {setting.RESIDUE[case]} modulo 8")
    if int(np.floor(positions["exact"])) != end:
        raise RuntimeError(f"exact claim end {positions['exact']:.3f} against the read end {end}")
    return channel, positions


def main():
    out, seed = testscript.arguments()
    case = topcapture.case_of(setting.CASE_OF_SEED, seed)
    rng = np.random.default_rng(seed + 2600)
    window, mode = topcapture.draw_mode(rng)
    scale = setting.SCALE + rng.uniform(-2e-4, 2e-4)
    channel, seeds = topscene.draw_channel(mode, rng, setting, scale)
    channel, positions = place(mode, channel, seed, case)
    claim_ends = {formula: int(np.floor(v)) for formula, v in positions.items()}

    # stop and resume
    frame = setting.stop_frame(mode, claim_ends[setting.PLACED_ON[case]], case)
    resume = setting.RESUME_CYCLES.get(case)
    index = end = None
    if resume is None:
        index = setting.stop_index(mode, frame)
        end = setting.capture_end(index)
    else:
        bits = resume * topcapture.CORE_PERIOD_PS / topcapture.BIT_PERIOD_PS
        if setting.STOP_BIT + bits >= topcapture.FRAME_BITS - 2:
            raise RuntimeError(f"a resume {resume} cycles after bit {setting.STOP_BIT} leaves "
                               f"the frame")
    outcome = setting.outcome(claim_ends["exact"], end)
    if outcome != setting.OUTCOME[case]:
        raise RuntimeError(f"case {case} planned with claim end {claim_ends['exact']} and capture "
                           f"end {end} gives {outcome}")
    if case == "held_past_reads" and not claim_ends["exact"] <= end < claim_ends["padded"]:
        raise RuntimeError(f"capture end {end} not between the claim ends {claim_ends}")
    if case == "needed" and claim_ends["exact"] != end + 1:
        raise RuntimeError(f"capture end {end} is not the job's last read")

    mode.llr_gain = toprefine.model_llr_gain(mode, [channel], seed, setting.LEAD_FB,
                                             setting.GAP_FB, setting.TAIL_FB)
    events = [("capture_stop_at", f"{frame} {setting.STOP_BIT} {setting.SETTLE_CYCLES}")]
    tail, dumps = [], ""
    if resume is not None:
        tail.append(("capture_resume_after", resume))
        first = claim_ends["padded"] - setting.RING_WINDOW
        slot = first % 2 ** mode.ring_log2
        dumps = (f"{toptest.RING_BASE + topcapture.FRAME_BYTES * slot:010x} "
                 f"{topcapture.FRAME_BYTES * 2 * setting.RING_WINDOW} ring_window.hex\n")
    topcapture.write_bench(out, setting, mode, channel, seeds, setting.PACKETS, events, tail,
                           dumps)
    plan = {"case": case, "refine_win": window, "llr_gain": round(mode.llr_gain * 256),
            "placed_on": setting.PLACED_ON[case], "claim_end": claim_ends,
            "position": positions, "stop_frame": frame, "stop_bit": setting.STOP_BIT,
            "resume_cycles": resume, "stop_index": index, "capture_end": end,
            "outcome": outcome}
    (out / "plan.json").write_text(json.dumps(plan, indent=1) + "\n")
    print(f"case {case}, W_r {window}, claim end {claim_ends['exact']} exact and "
          f"{claim_ends['padded']} on the padded formula ({positions['exact']:.3f} and "
          f"{positions['padded']:.3f} before the floor), CTRL 0x2 on bit {setting.STOP_BIT} of "
          f"stimulus frame {frame}"
          + (f", 0x3 {resume} cycles later" if resume is not None else
             f", stop index {index}, capture end {end}")
          + f", expected {outcome}, LLR gain {plan['llr_gain']}/256")


if __name__ == "__main__":
    main()
