import numpy as np

import mode as modes
import plant

SCALE = 0.004
SNR_DB = 17.0              # 1,200 LSB rms of noise in the band against 8,500 of signal
REFINE_WIN = 277           # 9 lags above the commit rule's lower bound, OSR Lg + 32
LEAD_FB = 480              # holds the W_r + rs_taps / 2 samples that the preamble span reads ahead
GAP_FB = 96
TAIL_FB = 600              # covers the postamble span and its claim end


def test_mode():
    """N 512 CP at OSR 2 and R 2, Lg 118, one block, 128-sample hyperbolic references and the
    pass on. The first block window starts 3 samples after the preamble."""
    mode = modes.Mode(fc_hz=60.5e3, cic_ratio=2, osr=2, n=512, lg=118, lpc=4, cp_mode=True,
                      nblk=1, pilot_dp=4, omp_o=2, modulation="qpsk", pre_len=128, post_len=128,
                      gap=11, refine_enable=True, refine_win=REFINE_WIN)
    mode.s_max = min(32, mode.pilot_count // 4)
    modes.build_tables(mode)
    modes.use_hfm(mode)
    assert mode.d0 == 139 and mode.d0 - mode.osr * mode.lpc == mode.pre_len + 3
    assert not mode.rule_violations(), mode.rule_violations()
    return mode


def channel(rng):
    path = plant.Path(delay=0.0, gain=np.exp(2j * np.pi * rng.uniform()), scale=SCALE,
                      fading_hz=0.0, fading_depth=0.0)
    return plant.Plant(paths=[path], snr_db=np.full(8, SNR_DB))
