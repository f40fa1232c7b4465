import numpy as np

import mode as modes
import plant

SCALE_OF_SEED = {1: -0.01, 2: 0.0, 3: 0.01}
FC_HZ = 140e3
GAP_FB = 96
TAIL_FB = 300          # covers the postamble span, so the claim end is written before the stream ends

# Short packet of the CI run, and the requirements' condition for the long run. The ambient noise
# below the band is about 36 dB above the noise in the band at fc = 140 kHz and B = 4 kHz, so the
# signal sits low enough at the ADC to keep that noise 5 sigma under full scale. The lead holds the
# W_r + rs_taps / 2 samples that the preamble span reads ahead of the preamble.
VARIANTS = {
    "short": dict(n=128, lg=16, lpc=4, nblk=1, pilot_dp=2, ref_len=96, gap=52, det_theta=0.15,
                  det_hold=32, post_margin=32, refine_win=96, snr_db=15.0, adc_level_dbfs=-45.0,
                  lead_fb=160),
    "long": dict(n=256, lg=64, lpc=8, nblk=3, pilot_dp=2, ref_len=512, gap=528, det_theta=0.08,
                 det_hold=128, post_margin=80, refine_win=160, snr_db=5.0, adc_level_dbfs=-52.0,
                 lead_fb=320),
}


def test_mode(variant="short"):
    """B = 4 kHz at OSR 2 (R = 24) with fc/B = 35, hyperbolic references and the pass enabled."""
    v = VARIANTS[variant]
    mode = modes.Mode(fc_hz=FC_HZ, cic_ratio=24, osr=2, n=v["n"], lg=v["lg"], lpc=v["lpc"],
                      nblk=v["nblk"], pilot_dp=v["pilot_dp"], omp_o=2, modulation="qpsk",
                      pre_len=v["ref_len"], post_len=v["ref_len"], gap=v["gap"],
                      det_theta=v["det_theta"], det_hold=v["det_hold"], post_margin=v["post_margin"],
                      refine_enable=True, refine_win=v["refine_win"])
    mode.s_max = min(32, mode.pilot_count // 4)
    modes.build_tables(mode)
    modes.use_hfm(mode)

    # The sweeps move by up to 1% of sweep_delay, and the gaps must hold that and the hold window.
    assert mode.gap > 0.01 * mode.sweep_delay + mode.det_hold / 4
    assert not mode.rule_violations(), mode.rule_violations()
    return mode


def multipath(rng, scale, mode, variant):
    """A steady direct path and two surface paths inside the guard, every path at exactly scale."""
    guard_s = (mode.lg - mode.lpc - 1) / mode.bw
    paths = [plant.Path(delay=0.0, gain=np.exp(2j * np.pi * rng.uniform()), scale=scale,
                        fading_hz=rng.uniform(0.2, 1.0), fading_depth=0.1)]
    for delay in np.sort(rng.uniform(0.2, 0.95, 2)) * guard_s:
        paths.append(plant.Path(delay=float(delay),
                                gain=rng.uniform(0.2, 0.5) * np.exp(2j * np.pi * rng.uniform()),
                                scale=scale, fading_hz=rng.uniform(1.0, 3.0), fading_depth=0.5))
    return plant.Plant(paths=paths, snr_db=np.full(8, VARIANTS[variant]["snr_db"]),
                       level_dbfs=VARIANTS[variant]["adc_level_dbfs"])
