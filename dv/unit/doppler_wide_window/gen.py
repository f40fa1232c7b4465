import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import doppler_trials  # noqa: E402
import mode as modes  # noqa: E402
import plant  # noqa: E402
import regmap  # noqa: E402

RING_LOG2 = 14
SCALES = (0.0, -0.004, 0.004)
SNR_DB = 30.0

# Refinement window of each seed. At 280 and 300 lags both profiles hold wide plateaus of the
# block data beside the references, which the alignment floor must keep out of the scores.
WINDOWS = {1: 280, 2: 300, 3: 220}


def make_mode():
    """N 128 at OSR 4, one block and 128-sample hyperbolic references 8 samples from the block."""
    mode = modes.Mode(fc_hz=140e3, cic_ratio=24, osr=4, n=128, lg=32, lpc=8, nblk=1, pre_len=128,
                      post_len=128, gap=8, s_max=8, det_theta=0.25, det_hold=48, post_margin=16)
    modes.build_tables(mode)
    modes.use_hfm(mode)
    return mode


def one_path_plant(rng, scale):
    path = plant.Path(delay=0.0, gain=np.exp(2j * np.pi * rng.uniform()), scale=scale,
                      fading_hz=0.5, fading_depth=0.0)
    return plant.Plant(paths=[path], snr_db=np.full(8, SNR_DB))


def build(out, seed):
    out = pathlib.Path(out)
    mode = make_mode()
    mode.refine_enable, mode.refine_win = True, WINDOWS[seed]
    assert not mode.rule_violations(), mode.rule_violations()

    # The trial builder sizes each stream for the packet length of the Doppler trials, so it is
    # set to this packet for the call.
    doppler_trials.PLANTS["one_path"] = one_path_plant
    packet_fb = doppler_trials.PACKET_FB
    doppler_trials.PACKET_FB = mode.packet_fb
    try:
        doppler_trials.build_case(out, mode, "one_path", SCALES, seed, with_model=False)
    finally:
        doppler_trials.PACKET_FB = packet_fb

    # resampler prototype after the references, in the bank of rs_bank = 0
    lines = (out / "tbl.txt").read_text().split("\n")[1:]
    lines = [line for line in lines if line]
    lines += [f"4 0 {index} {word}" for index, word in enumerate(regmap.proto_words(mode))]
    (out / "tbl.txt").write_text(f"{len(lines)}\n" + "\n".join(lines) + "\n")
    (out / "refine_cfg.txt").write_text(f"{mode.refine_win} {RING_LOG2}\n")
    return mode


if __name__ == "__main__":
    build(sys.argv[1], int(sys.argv[2]))
