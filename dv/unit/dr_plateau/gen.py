#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "dr_common"))
sys.path.insert(0, str(HERE.parents[1] / "model"))
import doppler_trials  # noqa: E402
import dr_case  # noqa: E402
import mode as modes  # noqa: E402
import plant  # noqa: E402
import refine  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])

# One-block packets with CP blocks, N 512 at OSR 2, Lpc 4 and 128-sample references, the first
# block window 3 samples after the preamble, one path at 17 dB per hydrophone. The preamble span
# takes in the block data after its reference and the postamble span the data before its own,
# and without a floor their products win the alignment inside the interval bound OSR Lg + 32.
# Seeds 1 and 2 take Lg 118 at the least window of the commit rule, 268, and at 277, with the
# scale +0.004. Seeds 3 to 5 vary the scale, the guard and the window. Each setting gives Lg,
# W_r, the plant's scale and the seed of the packet, plant and noise.
SETTINGS = {1: (118, 268, 0.004, 1), 2: (118, 277, 0.004, 1), 3: (118, 277, -0.004, 3),
            4: (110, 255, 0.004, 2), 5: (122, 291, -0.004, 1)}
SNR_DB = 17.0
COARSE_ERROR = (0.3, -0.2, 1e-5)   # coarse t_pre, t_post (samples) and scale against the plant


def make_mode(lg):
    mode = modes.Mode(fc_hz=140e3, cic_ratio=24, osr=2, n=512, lg=lg, lpc=4, cp_mode=True,
                      nblk=1, pre_len=128, post_len=128, gap=11, s_max=8)
    modes.build_tables(mode)
    assert mode.d0 - mode.osr * mode.lpc == mode.pre_len + 3 and not mode.rule_violations()
    return mode


def one_path_plant(rng, scale):
    path = plant.Path(delay=0.0, gain=np.exp(2j * np.pi * rng.uniform()), scale=scale,
                      fading_hz=0.5, fading_depth=0.0)
    return plant.Plant(paths=[path], snr_db=np.full(8, SNR_DB))


def spans_at_ports(mode, bb, t_pre, t_post, scale, win):
    """Resampler outputs of both spans as 16-bit I and Q, one row per hydrophone."""
    spans = []
    for start, length in ((t_pre, mode.pre_len), (t_post, mode.post_len)):
        span = refine.read_span(mode, bb, start - win * (1 + scale), scale, length + 2 * win)
        spans.append(np.clip(np.round(span.real), -32768, 32767)
                     + 1j * np.clip(np.round(span.imag), -32768, 32767))
    return spans


lg, win, plant_scale, stimulus = SETTINGS[seed]
mode = make_mode(lg)
assert win >= mode.osr * lg + refine.modes.REFINE_COARSE_ERROR

# The trial builder sizes its stream for the packet of the Doppler trials, so it is set to
# this packet for the call.
doppler_trials.PLANTS["one_path"] = one_path_plant
doppler_trials.PACKET_FB = mode.packet_fb
rng = np.random.default_rng(stimulus)
re, im, _ = doppler_trials.build_trial(mode, "one_path", plant_scale, rng)
bb = re + 1j * im

ratio = dr_case.ONE + round((plant_scale + COARSE_ERROR[2]) * dr_case.ONE)
scale = ratio / dr_case.ONE - 1
t_pre = round((doppler_trials.LEAD_FB + COARSE_ERROR[0]) * 256)
t_post = round((doppler_trials.LEAD_FB + mode.l_nom * (1 + plant_scale) + COARSE_ERROR[1]) * 256)
spans_pre, spans_post = spans_at_ports(mode, bb, t_pre / 256, t_post / 256, scale, win)
built = (mode.tables["pre"], mode.tables["post"], spans_pre, spans_post)

# The case must still be one that the alignment without a floor gets wrong inside the bound.
bound = mode.osr * lg + refine.modes.REFINE_COARSE_ERROR
plain = refine.refine_profile(spans_pre, spans_post, *built[:2], win, 0xFF, bound=bound,
                              floor=0.0)
print(f"Lg {lg}, W_r {win}, plant scale {plant_scale:+.4f}, bound {bound}: without a floor "
      f"alignment {plain.align}, lags {plain.lag_pre} and {plain.lag_post}")
if abs(plain.lag_post - plain.lag_pre) <= mode.osr * lg // 2:
    sys.exit("the alignment without a floor finds the reference peaks, so the case tests nothing")

case = dr_case.Case(seed=seed, len_pre=mode.pre_len, len_post=mode.post_len, win=win,
                    ratio=ratio, t_pre=t_pre, t_post=t_post, lg=lg, osr_log2=1)
result = dr_case.write_case(builddir, case, built)
print(f"model: alignment {result.align}, lags {result.lag_pre} and {result.lag_post}, fine "
      f"{result.fine_pre} and {result.fine_post}")
