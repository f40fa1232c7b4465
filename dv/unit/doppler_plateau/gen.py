import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import mode as modes  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "doppler_common"))
import refine_case  # noqa: E402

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


def build(out, seed):
    out = pathlib.Path(out)
    mode = make_mode()
    mode.refine_enable, mode.refine_win = True, window(seed)
    assert mode.d0 - mode.osr * mode.lpc == mode.pre_len + 3
    assert not mode.rule_violations(), mode.rule_violations()

    refine_case.build_trials(out, mode, "plateau", refine_case.one_path_plant(SNR_DB), SCALES,
                             seed, bb_rms=SIGNAL_RMS * np.sqrt(1 + 10 ** (-SNR_DB / 10)))
    refine_case.add_pass_tables(out, mode, mode.refine_win, RING_LOG2)
    return mode


if __name__ == "__main__":
    build(sys.argv[1], int(sys.argv[2]))
