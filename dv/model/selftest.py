#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

import numpy as np
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parent))

import mode as modes                      # noqa: E402
import plant                              # noqa: E402
import receiver                           # noqa: E402
import stimulus                           # noqa: E402
import transmitter                        # noqa: E402

RESULTS = []


def report(name, ok, detail):
    RESULTS.append(ok)
    print(f"{'PASS' if ok else 'FAIL'} {name}: {detail}")


def band_limited_noise(rng, length, band):
    x = rng.standard_normal(length) + 1j * rng.standard_normal(length)
    taps = signal.firwin(255, band, window=("kaiser", 10.0))
    return signal.lfilter(taps, 1.0, x)


# RESAMPLER AGAINST RESAMPLE_POLY
def check_resampler(mode, rng):
    x = band_limited_noise(rng, 6000, 0.7 / mode.osr)
    for up, down in ((1, mode.osr), (200, 201 * mode.osr), (201, 200 * mode.osr)):
        count = (len(x) - 400) * up // down
        positions = np.arange(count) * down / up
        ours = receiver.resample(mode, x[:, None], positions)[:, 0]
        ref = signal.resample_poly(x, up, down, window=("kaiser", 12.0))[:count]
        inner = slice(100, count - 100)
        err = np.sum(np.abs(ours[inner] - ref[inner]) ** 2) / np.sum(np.abs(ref[inner]) ** 2)
        report(f"resampler ratio {up}/{down}", 10 * np.log10(err) < -50, f"error {10 * np.log10(err):.1f} dB")


# OVERLAP-ADD AND FFT AGAINST NUMPY
def check_fft(mode, rng):
    n, lg = mode.n, mode.lg
    symbols = (rng.choice([-1, 1], n) + 1j * rng.choice([-1, 1], n)) / np.sqrt(2)
    body = np.fft.ifft(symbols) * np.sqrt(n)
    block = np.concatenate([body, np.zeros(lg)])
    taps = np.zeros(lg, dtype=complex)
    taps[[0, 5, 17, lg - mode.lpc]] = [1.0, 0.5j, -0.3, 0.2]
    rx = np.convolve(block, taps)[:n + lg]
    window = np.concatenate([np.zeros(mode.lpc), rx])[:n + lg]
    y = receiver.demodulate(mode, window[:, None], 0.0)[:, 0]
    k = np.arange(n)
    expect = symbols * np.sqrt(n) / np.sqrt(n) * np.fft.fft(np.concatenate([taps, np.zeros(n - lg)]))
    expect = expect * np.exp(-2j * np.pi * k * mode.lpc / n) * np.sqrt(n)
    err = np.max(np.abs(y - expect)) / np.max(np.abs(expect))
    report("ZP overlap-add and FFT", err < 1e-9, f"max relative error {err:.2e}")


# OMP ON A SYNTHETIC SPARSE CHANNEL
def check_omp(mode, rng):
    delays = np.array([0.0, 3.5, 9.0, float(mode.lg)])
    gains = np.array([1.0, 0.6j, -0.4, 0.3 + 0.2j])
    k_signed = mode.pilot_signed()
    clean = np.exp(-2j * np.pi * np.outer(k_signed, delays) / mode.n) @ gains
    noise_var = 1e-6
    noisy = clean + np.sqrt(noise_var / 2) * (rng.standard_normal(len(clean)) + 1j * rng.standard_normal(len(clean)))
    found, est, energy = receiver.omp(mode, noisy, noise_var)
    order = np.argsort(found)
    ok = len(found) == len(delays) and np.allclose(np.sort(found), delays)
    ok = ok and np.allclose(est[order], gains[np.argsort(delays)], atol=1e-2)
    report("OMP recovers four paths, one at the guard edge", ok, f"delays {np.sort(found)}")
    report("OMP residual never increases", all(b <= a + 1e-12 for a, b in zip(energy, energy[1:])),
           f"{len(energy) - 1} iterations")
    report("OMP picks no atom twice", len(set(found)) == len(found), f"{len(found)} atoms")


# LLR SIGNS AT HIGH SNR
def check_llr(rng):
    for name in ("bpsk", "qpsk", "16qam", "64qam"):
        width = modes.BITS_PER_SYMBOL[name]
        bits = rng.integers(0, 2, 600 * width)
        x = transmitter.map_bits(bits, name)
        x = x + 0.01 * (rng.standard_normal(len(x)) + 1j * rng.standard_normal(len(x)))
        llr = receiver.max_log_llr(x, np.full(len(x), 100.0), name)
        agree = np.mean((llr < 0) == (bits == 1))
        report(f"LLR signs {name}", agree == 1.0, f"agreement {agree:.4f}")
    report("Gray mapping 16-QAM", np.array_equal(transmitter.pam_levels(2), [-3, -1, 3, 1]),
           f"levels {transmitter.pam_levels(2)}")
    report("Gray mapping 64-QAM", np.array_equal(transmitter.pam_levels(3), [-7, -5, -1, -3, 7, 5, 1, 3]),
           f"levels {transmitter.pam_levels(3)}")


# DOWNCONVERSION
def check_ddc(mode):
    frames = 8192
    offset = 5e3
    t = np.arange(frames) / mode.fs
    adc = np.round(0.25 * (2 ** 23) * np.cos(2 * np.pi * (mode.fc_exact + offset) * t))
    bb = receiver.ddc(mode, np.repeat(adc[:, None], 8, axis=1))[:, 0][200:]
    spectrum = np.abs(np.fft.fft(bb * np.hanning(len(bb))))
    peak = np.fft.fftfreq(len(bb), 1 / mode.fb)[np.argmax(spectrum)]
    amplitude = np.sqrt(np.mean(np.abs(bb) ** 2))
    report("DDC tone frequency", abs(peak - offset) < mode.fb / len(bb) * 1.5, f"{peak:.1f} Hz")
    report("DDC gain", abs(amplitude - 0.125) < 0.01, f"amplitude {amplitude:.4f} for a 0.25 tone")


def check_fir_gain():
    """The device's CIC keeps R^5 / 2^cic_shift, so the host taps must take it out at DC. The
    least-squares droop fit alone leaves up to 0.06 dB there."""
    worst = 0.0
    for ratio in (2, 3, 5, 12, 24):
        mode = modes.build_tables(modes.Mode(cic_ratio=ratio, fc_hz=40e3))
        gain = np.sum(mode.tables["fir"]) * ratio ** modes.CIC_ORDER / 2 ** mode.cic_shift
        worst = max(worst, abs(20 * np.log10(gain)))
    report("DDC taps correct the CIC fine gain", worst < 0.1, f"worst DC gain {worst:.3f} dB")


# DETECTOR FRACTIONAL PEAK
def check_peak(mode, rng):
    ref = mode.tables["pre"]
    worst = 0.0
    for shift in rng.uniform(0, 1, 8):
        pad = np.concatenate([np.zeros(100), ref, np.zeros(100)])
        moved = receiver.band_limited(pad, np.arange(len(pad)) - shift)
        c, _ = receiver.correlate(moved, ref)
        peak = int(np.argmax(np.abs(c[:len(pad) - len(ref)])))
        worst = max(worst, abs(receiver.fine_peak(c, peak) - 100 - shift))
    report("fractional peak", worst < 1 / 32, f"worst error {worst:.4f} sample")


# DOPPLER REFINEMENT
def check_refinement(rng):
    import doppler_trials
    import refine

    # Two paths 16 samples apart whose powers swap by 3.5 dB between the ends, which power
    # profiles would align one path off. The floor under the amplitudes gives way near 3.8 dB.
    w_r, delay = 40, 5.3
    mode = doppler_trials.make_mode(140e3)
    ref = mode.tables["pre"]
    pad = np.concatenate([np.zeros(w_r), ref, np.zeros(w_r)])
    spans = []
    for gains in ((1.0, 0.668), (0.668, 1.0)):
        rows = np.zeros((8, len(pad)), dtype=complex)
        for h in range(8):
            for path, gain in zip((delay, delay + 16), gains):
                phase = np.exp(2j * np.pi * rng.uniform())
                rows[h] += gain * phase * receiver.band_limited(pad, np.arange(len(pad)) - path)
        spans.append(rows)
    found = refine.refine_profile(spans[0], spans[1], ref, ref, w_r, 0xFF)
    path = delay + 16 * round((found.t_pre - delay) / 16)
    ok = found.align == 0 and found.lag_pre == found.lag_post and path in (delay, delay + 16)
    ok = ok and abs(found.t_pre - path) < 1 / 16 and abs(found.t_post - path) < 1 / 16
    report("refinement keeps one path through a 3.5 dB swap", ok,
           f"align {found.align}, lags {found.lag_pre} and {found.lag_post}, "
           f"times {found.t_pre:.4f} and {found.t_post:.4f} for {delay} or {delay + 16}")

    # one path without noise at a = +1% and fc/B = 35, where the coarse scale is 1e-5 off
    doppler_trials.PLANTS["selftest"] = doppler_trials.diagnose_plant(1, False, 80.0)
    re, im, _ = doppler_trials.build_trial(mode, "selftest", 0.01, rng)
    found = doppler_trials.float_estimates(mode, re, im)
    coarse, refined = found["spec_scale"] - 0.01, found["refined_scale"] - 0.01
    start = found["refined_t_pre"] - doppler_trials.LEAD_FB
    report("refined scale without noise at a = +1%", abs(refined) < 1e-6 and abs(start) < 0.05,
           f"error {refined:+.1e} (coarse {coarse:+.1e}), preamble start {start:+.3f} sample")


# REFINEMENT IN THE RECEIVER
def check_refined_receive(rng):
    """One steady path at a = +1% and fc/B = 35 with the pass enabled, then disabled."""
    mode = modes.Mode(fc_hz=140e3, cic_ratio=24, osr=2, n=128, lg=16, lpc=4, nblk=1, pre_len=96,
                      post_len=96, gap=52, det_theta=0.15, det_hold=32, post_margin=32,
                      refine_enable=True, refine_win=96)
    modes.use_hfm(modes.build_tables(mode))
    path = plant.Path(delay=0.0, gain=1.0, scale=0.01)
    scene = stimulus.build_scenario([mode], [plant.Plant(paths=[path], snr_db=np.full(8, 30.0))],
                                    seed=int(rng.integers(1 << 30)), lead_fb=160, tail_fb=300)
    _, refined = receiver.receive(mode, scene.adc)
    mode.refine_enable = False
    _, coarse = receiver.receive(mode, scene.adc)
    if len(refined) != 1 or len(coarse) != 1 or refined[0].status != "ok":
        report("refinement in receive", False, f"{len(refined)} and {len(coarse)} packets")
        return
    r = refined[0]
    job_ok = abs(receiver.corrected_time(mode, r.t_pre, r.scale) - r.job_t_pre) < 1e-9
    report("refinement in receive at a = +1%",
           r.refine == "ok" and abs(r.scale - 0.01) < 2e-5 and job_ok and coarse[0].refine == ""
           and abs(coarse[0].scale - r.coarse_scale) < 1e-12,
           f"refined error {r.scale - 0.01:+.1e}, coarse {r.coarse_scale - 0.01:+.1e}, pass "
           f"{r.refine or 'off'}, job time consistent {job_ok}")


# END TO END AT HIGH SNR
def check_end_to_end(mode, rng):
    mode.sweep_delay = receiver.sweep_delay(mode)
    for scale in (-0.01, 0.0, 0.01, 0.005):
        plants = [plant.default_plant(scale=scale, rng=rng, guard_s=16 / mode.bw, snr_db=25.0)]
        scene = stimulus.build_scenario([mode], plants, seed=int(rng.integers(1 << 30)))
        _, results = receiver.receive(mode, scene.adc, [p.symbols for p in scene.packets])
        if len(results) != 1 or results[0].status != "ok":
            report(f"end to end a={scale:+.3f}", False, f"{len(results)} packets")
            continue
        res = results[0]
        agree = np.mean((res.llr_float < 0) == (scene.packets[0].bits == 1))
        report(f"end to end a={scale:+.3f}", agree > 0.999 and abs(res.scale - scale) < 1e-4,
               f"scale error {res.scale - scale:+.2e}, sign agreement {agree:.4f}, "
               f"post-EQ SNR {res.post_snr_db:.1f} dB")


# TOP-LEVEL CHECKS CAN FAIL
def check_top_checker():
    import contextlib
    import io
    import tempfile

    import toptest
    import topcheck
    seed = 7
    mode = toptest.e2e_mode()
    setup = toptest.Setup(mode, toptest.standard_plants(mode, 2, np.random.default_rng(seed)))
    toptest.run_model(setup, seed)
    with tempfile.TemporaryDirectory() as folder:
        toptest.save_expected(setup, folder, {"expected_jobs": 2})
        verdicts = []
        for flip in (0, 7):
            topcheck.write_model_dumps(setup, folder, flip_every=flip)
            checker = topcheck.Checker(folder)
            with contextlib.redirect_stdout(io.StringIO()):
                for packet in range(2):
                    checker.check_packet(packet, packet)
                verdicts.append(checker.verdict())
    report("top-level checks accept the model as device", verdicts[0] == 0, f"exit {verdicts[0]}")
    report("top-level checks reject flipped LLRs", verdicts[1] == 1, f"exit {verdicts[1]}")


def main():
    rng = np.random.default_rng(2024)
    mode = modes.build_tables(modes.Mode(pilot_wrap=True, s_max=28))
    check_resampler(mode, rng)
    check_fft(mode, rng)
    check_omp(mode, rng)
    check_llr(rng)
    check_ddc(mode)
    check_fir_gain()
    check_peak(mode, rng)
    check_refinement(rng)
    check_refined_receive(rng)
    check_end_to_end(mode, rng)
    check_top_checker()
    failed = RESULTS.count(False)
    print(f"{len(RESULTS) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
