import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import doppler_trials  # noqa: E402
import mode as modes  # noqa: E402
import plant  # noqa: E402
import regmap  # noqa: E402

RING_LOG2 = 14
SCALES = (0.004, -0.004)
SNR_DB = 17.0              # 1,200 LSB rms of noise in the band
SIGNAL_RMS = 8500.0

# W_r of each seed: the commit rule's lower bound OSR Lg + 32 (268) and 9 lags above it
WINDOWS = (268, 277)


def make_mode():
    """N 512 CP at OSR 2, Lg 118, one block and 128-sample hyperbolic references. The first
    block window starts 3 samples after the preamble."""
    mode = modes.Mode(fc_hz=140e3, cic_ratio=24, osr=2, n=512, lg=118, lpc=4, cp_mode=True,
                      nblk=1, pre_len=128, post_len=128, gap=11, pilot_dp=4, omp_o=2,
                      modulation="qpsk")
    mode.s_max = min(32, mode.pilot_count // 4)
    modes.build_tables(mode)
    modes.use_hfm(mode)
    return mode


def window(seed):
    return WINDOWS[(seed - 1) % len(WINDOWS)]


def one_path_plant(rng, scale):
    path = plant.Path(delay=0.0, gain=np.exp(2j * np.pi * rng.uniform()), scale=scale,
                      fading_hz=0.5, fading_depth=0.0)
    return plant.Plant(paths=[path], snr_db=np.full(8, SNR_DB))


def build(out, seed):
    out = pathlib.Path(out)
    mode = make_mode()
    mode.refine_enable, mode.refine_win = True, window(seed)
    assert mode.d0 - mode.osr * mode.lpc == mode.pre_len + 3
    assert not mode.rule_violations(), mode.rule_violations()

    # The trial builder sizes each stream for the packet of the Doppler trials and scales the
    # noisy samples to BB_RMS, so both are set to this case for the call.
    saved = doppler_trials.PACKET_FB, doppler_trials.BB_RMS
    doppler_trials.PLANTS["plateau"] = one_path_plant
    doppler_trials.PACKET_FB = mode.packet_fb
    doppler_trials.BB_RMS = SIGNAL_RMS * np.sqrt(1 + 10 ** (-SNR_DB / 10))
    try:
        doppler_trials.build_case(out, mode, "plateau", SCALES, seed, with_model=False)
    finally:
        doppler_trials.PACKET_FB, doppler_trials.BB_RMS = saved

    # resampler prototype after the references, in the bank of rs_bank = 0
    lines = (out / "tbl.txt").read_text().split("\n")[1:]
    lines = [line for line in lines if line]
    lines += [f"4 0 {index} {word}" for index, word in enumerate(regmap.proto_words(mode))]
    (out / "tbl.txt").write_text(f"{len(lines)}\n" + "\n".join(lines) + "\n")
    (out / "refine_cfg.txt").write_text(f"{mode.refine_win} {RING_LOG2}\n")
    return mode


if __name__ == "__main__":
    build(sys.argv[1], int(sys.argv[2]))
