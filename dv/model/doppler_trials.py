#!/usr/bin/env python3
import os

for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import argparse
import json
import multiprocessing
import shutil
import subprocess
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import mode as modes   # noqa: E402
import plant           # noqa: E402
import receiver        # noqa: E402
import refine          # noqa: E402
import transmitter     # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
TEST_DIR = ROOT / "dv" / "unit" / "doppler_coarse"
TARGET = 2e-5
PACKET_FB = 4000            # 0.5 s at fb = 8 kS/s
REF_LEN = 512
NBLK = 3
SWEEP_FRACTION = 0.39375     # of fb, as the linear chirps of the model's tables
W_R = 160                   # refinement window, OSR Lg plus the coarse error
REFINE_OPTIONS = {}
LEAD_FB = 400
TAIL_FB = 700
BB_RMS = 3000.0             # LSB rms of the injected samples
SNR_DB = 5.0


# MODE
def make_mode(fc_hz=140e3, ref_len=REF_LEN, nblk=NBLK):
    """B = 4 kHz at OSR 2 with a packet of exactly 0.5 s and equal hyperbolic references."""
    n, lg, osr = 256, 64, 2
    mode = modes.Mode(fc_hz=fc_hz, cic_ratio=24, osr=osr, n=n, lg=lg, lpc=8, nblk=nblk,
                      pre_len=ref_len, post_len=ref_len, det_theta=0.08, det_hold=128,
                      post_margin=80, modulation="qpsk")
    mode.gap = (PACKET_FB - 2 * ref_len - nblk * osr * (n + lg)) // 2
    assert mode.packet_fb == PACKET_FB and not mode.rule_violations()
    modes.build_tables(mode)
    sweep_hz = SWEEP_FRACTION * mode.fb
    sweep = refine.hfm_reference(ref_len, mode.fc_exact, mode.fb, sweep_hz)
    mode.tables["pre"] = modes.quantize_reference(sweep)
    mode.tables["post"] = mode.tables["pre"].copy()
    mode.sweep_delay = refine.hfm_sweep_delay(ref_len, mode.fc_exact, sweep_hz)

    # At 1% the sweep peaks move by sweep_delay / 100 samples. The gaps must be wider, or the
    # correlation window of each reference takes in block samples on one side only.
    assert mode.gap > abs(mode.sweep_delay) * 0.01 + mode.det_hold / 4
    return mode


# PLANTS
def multipath_plant(rng, scale):
    """A steady direct path and two or three surface paths that fade on their own."""
    extra = int(rng.integers(2, 4))
    paths = [plant.Path(delay=0.0, gain=np.exp(2j * np.pi * rng.uniform()), scale=scale,
                        fading_hz=rng.uniform(0.2, 1.0), fading_depth=0.1)]
    delays = np.sort(rng.uniform(1e-3, 8e-3, extra))
    for delay in delays:
        amplitude = rng.uniform(0.2, 0.5)
        paths.append(plant.Path(delay=delay, gain=amplitude * np.exp(2j * np.pi * rng.uniform()),
                                scale=scale, fading_hz=rng.uniform(1.0, 3.0), fading_depth=0.5))
    return plant.Plant(paths=paths, snr_db=np.full(8, SNR_DB))


def two_path_plant(rng, scale):
    """Two equal-power paths 2 ms apart, each fully scattered and fading on its own."""
    paths = []
    for delay in (0.0, 2e-3):
        paths.append(plant.Path(delay=delay, gain=np.exp(2j * np.pi * rng.uniform()), scale=scale,
                                fading_hz=rng.uniform(1.0, 3.0), fading_depth=1.0))
    return plant.Plant(paths=paths, snr_db=np.full(8, SNR_DB))


def two_path_steady_plant(rng, scale):
    """The two-path case without fading, which separates path choice from fading."""
    chosen = two_path_plant(rng, scale)
    for path in chosen.paths:
        path.fading_depth = 0.0
    return chosen


PLANTS = {"multipath": multipath_plant, "two_path": two_path_plant,
          "two_path_steady": two_path_steady_plant}


# ONE TRIAL
def band_limited_read(x, positions, taps=48):
    """Kaiser-windowed sinc read of x at fractional positions, zero outside."""
    base = np.floor(positions).astype(np.int64)
    offsets = np.arange(-taps // 2 + 1, taps // 2 + 1)
    index = base[:, None] + offsets[None, :]
    dist = (positions - base)[:, None] - offsets[None, :]
    window = np.kaiser(taps + 1, 9.0)
    kernel = np.sinc(dist) * np.interp(dist, np.arange(-taps // 2, taps // 2 + 1), window)
    valid = (index >= 0) & (index < len(x))
    return np.sum(np.where(valid, x[np.clip(index, 0, len(x) - 1)], 0) * kernel, axis=1)


def ambient_noise(rng, length, mode, slope):
    """Complex noise at fb with the ambient power law around fc, unit power in the signal band.

    Noise is kept only inside the DDC passband, B/2 plus the 1% carrier Doppler, because the
    capture filter removes the rest before the detector sees it.
    """
    spec = (rng.standard_normal(length) + 1j * rng.standard_normal(length)) / np.sqrt(2)
    freqs = np.fft.fftfreq(length, 1 / mode.fb)
    shape = np.maximum(mode.fc_hz + freqs, 1e3) ** (slope / 2)
    spec = spec * shape * (np.abs(freqs) <= mode.bw / 2 + 0.01 * mode.fc_hz)
    in_band = np.abs(freqs) <= mode.bw / 2
    noise = np.fft.ifft(spec)
    return noise / np.sqrt(np.sum(np.abs(spec[in_band]) ** 2) / length ** 2)


def propagate_baseband(mode, chosen, baseband, start_s, frames, rng):
    """Every hydrophone at fb after an ideal mix with the nominal carrier."""
    t = np.arange(frames) / mode.fb
    out = np.zeros((frames, len(chosen.snr_db)), dtype=complex)
    for h in range(out.shape[1]):
        for path in chosen.paths:
            u = (t - start_s - path.delay - h * chosen.spacing_s) / (1 + path.scale)
            s = band_limited_read(baseband, u * mode.fb)
            gain = path.gain
            if path.fading_depth > 0:
                fade = plant.fading_process(rng, frames, mode.fb, path.fading_hz)
                gain = gain * (np.sqrt(1 - path.fading_depth) + np.sqrt(path.fading_depth) * fade)
            out[:, h] += gain * s * np.exp(2j * np.pi * mode.fc_exact * (u - t))
    return out


def build_trial(mode, kind, scale, rng):
    """Baseband at fb of one packet with noise before and after, 16-bit I and Q."""
    chosen = PLANTS[kind](rng, scale)
    packet = transmitter.transmit(mode, rng)
    start_s = LEAD_FB / mode.fb
    longest = max(abs(p.delay) for p in chosen.paths)
    frames = int(np.ceil(LEAD_FB + PACKET_FB * (1 + scale) + longest * mode.fb + TAIL_FB))
    clean = propagate_baseband(mode, chosen, packet.baseband, start_s, frames, rng)
    span = slice(LEAD_FB, LEAD_FB + int(PACKET_FB * (1 + scale)))
    power = np.mean(np.abs(clean[span]) ** 2)
    noisy = np.zeros_like(clean)
    for h in range(clean.shape[1]):
        noise = ambient_noise(rng, frames, mode, chosen.noise_slope)
        noisy[:, h] = clean[:, h] + noise * np.sqrt(power * 10 ** (-chosen.snr_db[h] / 10))
    gain = BB_RMS / np.sqrt(np.mean(np.abs(noisy[span]) ** 2))
    limit = 2 ** 15 - 1
    re = np.clip(np.round(noisy.real * gain), -limit - 1, limit).astype(np.int64)
    im = np.clip(np.round(noisy.imag * gain), -limit - 1, limit).astype(np.int64)
    return re, im, chosen


def build_trial_passband(mode, kind, scale, rng):
    """The same trial through the model's passband plant, 24-bit ADC and DDC, which is slower."""
    chosen = PLANTS[kind](rng, scale)
    packet = transmitter.transmit(mode, rng)
    start_s = LEAD_FB / mode.fb
    longest = max(abs(p.delay) for p in chosen.paths)
    total_s = start_s + PACKET_FB * (1 + scale) / mode.fb + longest + TAIL_FB / mode.fb
    decimation = 2 * mode.cic_ratio
    frames = int(np.ceil(total_s * mode.fs / decimation)) * decimation
    clean = plant.propagate(mode, chosen, packet.baseband, start_s, frames, rng)
    first = int(start_s * mode.fs)
    span = int(PACKET_FB * (1 + scale) / mode.fb * mode.fs)
    adc = plant.add_noise_and_quantize(mode, chosen, clean, np.mean(clean[first:first + span] ** 2), rng)
    bb = receiver.ddc(mode, adc)
    gain = BB_RMS / np.sqrt(np.mean(np.abs(bb) ** 2))
    limit = 2 ** 15 - 1
    re = np.clip(np.round(bb.real * gain), -limit - 1, limit).astype(np.int64)
    im = np.clip(np.round(bb.imag * gain), -limit - 1, limit).astype(np.int64)
    return re, im, chosen


# FLOATING-POINT ESTIMATES
def fd_table(phases=16, taps=8):
    """Blackman-windowed sinc of the detector's fine timing, unit sum per phase."""
    table = np.zeros((phases, taps))
    for phase in range(phases):
        x = np.arange(taps) - 3 - phase / phases
        window = 0.42 + 0.5 * np.cos(np.pi * x / 4) + 0.08 * np.cos(np.pi * x / 2)
        table[phase] = np.sinc(x) * window
        table[phase] /= table[phase].sum()
    return table


FD_TABLE = fd_table()


def specified_fine_time(c, peak):
    """8-tap interpolation of c(peak - 4 .. peak + 4) at 1/16 steps, then a parabola."""
    snapshot = np.zeros(11, dtype=complex)
    snapshot[:9] = c[peak - 4:peak + 5]
    power = np.zeros(33)
    for f in range(-16, 17):
        k, phase = f // 16, f % 16
        power[f + 16] = abs(np.dot(FD_TABLE[phase], snapshot[k + 1:k + 9])) ** 2
    best = int(np.argmax(power))
    vertex = 0.0
    if 0 < best < 32:
        left, mid, right = power[best - 1:best + 2]
        vertex = 0.5 * (left - right) / (left - 2 * mid + right)
    return peak + (best - 16 + vertex) / 16


def ideal_fine_time(c, peak, half=40):
    """Maximum of |c|^2 under a long Kaiser-sinc interpolator, searched to 1e-6 sample."""
    from scipy.optimize import minimize_scalar
    index = np.arange(peak - half, peak + half + 1)
    index = index[(index >= 0) & (index < len(c))]

    def negative_power(t):
        dist = t - index
        window = np.i0(10 * np.sqrt(np.clip(1 - (dist / (half + 1)) ** 2, 0, 1))) / np.i0(10)
        return -abs(np.sum(c[index] * np.sinc(dist) * window)) ** 2

    return minimize_scalar(negative_power, bounds=(peak - 1.5, peak + 1.5), method="bounded",
                           options={"xatol": 1e-6}).x


def hold_peak(c, energy, e_ref, mode, start, stop):
    """First crossing in [start, stop) and the largest metric in the hold window after it."""
    span = slice(start, stop + mode.det_hold)
    metric = np.abs(c[span]) ** 2 / np.maximum(energy[span] * e_ref, 1e-300)
    hits = np.flatnonzero(metric[:stop - start] >= mode.det_theta)
    if len(hits) == 0:
        return None, None
    first = int(hits[0])
    return start + first, start + first + int(np.argmax(metric[first:first + mode.det_hold + 1]))


def same_path_peak(c_pre, pre_first, pre_peak, c_post, post_first, post_peak, span=64, reach=32):
    """Postamble peak on the path of the preamble peak, by aligning the two |c|^2 profiles."""
    offset = pre_peak - pre_first
    if offset >= span:
        return post_peak
    profile_a = np.abs(c_pre[pre_first:pre_first + span]) ** 2
    profile_b = np.abs(c_post[post_first:post_first + span]) ** 2
    padded = np.concatenate([np.zeros(reach), profile_b, np.zeros(reach)])
    scores = [np.dot(profile_a, padded[reach + lag:reach + lag + span]) for lag in range(-reach, reach + 1)]
    target = offset + int(np.argmax(scores)) - reach
    candidates = [j for j in range(target - 2, target + 3) if 0 <= j <= span - 5]
    if not candidates:
        return post_peak
    return post_first + candidates[int(np.argmax(profile_b[candidates]))]


def float_estimates(mode, re, im, w_r=W_R):
    """Scale from the model's detector, and from the specified peak rules with two fine timings."""
    estimates = {"model_t_pre": float("nan"), "model_scale": float("nan"),
                 "spec_scale": float("nan"), "ideal_scale": float("nan")}
    found = [det for det in receiver.detect(mode, re + 1j * im) if det.status == "ok"]
    if found:
        estimates["model_t_pre"] = float(found[0].t_pre)
        estimates["model_scale"] = float(receiver.doppler_scale(mode, found[0].t_pre, found[0].t_post))

    # hydrophone sum shifted right by 3, hold-window peaks, postamble window and same-path rule
    x = np.floor(re.sum(axis=1) / 8) + 1j * np.floor(im.sum(axis=1) / 8)
    c_pre, e_pre = receiver.correlate(x, mode.tables["pre"])
    c_post, e_post = receiver.correlate(x, mode.tables["post"])
    e_ref = np.sum(np.abs(mode.tables["pre"]) ** 2)
    limit = len(x) - mode.pre_len - mode.det_hold
    pre_first, pre = hold_peak(c_pre, e_pre, e_ref, mode, 0, limit)
    if pre is None:
        return estimates
    spread = mode.l_nom * 10486 // 2 ** 20 + 1 + mode.post_margin
    low, high = pre + mode.l_nom - spread, pre + mode.l_nom + spread
    if high + 1 > limit:
        return estimates
    post_first, post = hold_peak(c_post, e_post, e_ref, mode, low, high + 1)
    if post is None:
        return estimates
    post = same_path_peak(c_pre, pre_first, pre, c_post, post_first, post)
    for name, timing in (("spec", specified_fine_time), ("ideal", ideal_fine_time)):
        interval = timing(c_post, post) - timing(c_pre, pre)
        estimates[f"{name}_scale"] = float(interval / mode.l_nom - 1)
    if w_r:
        estimates.update(refined_estimates(mode, re + 1j * im, specified_fine_time(c_pre, pre),
                                           specified_fine_time(c_post, post), w_r))
    return estimates


def ideal_lag(corr, lag, w_r, half=40):
    """Maximum of |c|^2 summed over channels under a long Kaiser sinc, near an integer lag."""
    from scipy.optimize import minimize_scalar
    index = np.arange(max(lag - half, -w_r), min(lag + half, w_r) + 1)

    def negative_power(t):
        dist = t - index
        window = np.i0(10 * np.sqrt(np.clip(1 - (dist / (half + 1)) ** 2, 0, 1))) / np.i0(10)
        return -np.sum(np.abs(corr[:, index + w_r] @ (np.sinc(dist) * window)) ** 2)

    return minimize_scalar(negative_power, bounds=(lag - 1.5, lag + 1.5), method="bounded",
                           options={"xatol": 1e-6}).x


def refined_estimates(mode, bb, t_pre_raw, t_post_raw, w_r):
    """Second pass from the specified coarse peaks, with the specified and an ideal fine timing."""
    coarse = (t_post_raw - t_pre_raw) / mode.l_nom - 1
    t_pre = t_pre_raw - mode.sweep_delay * coarse
    t_post = t_post_raw - mode.sweep_delay * coarse
    job = refine.refine_job(mode, bb, t_pre, t_post, coarse, w_r, **REFINE_OPTIONS)
    found = job.result
    ideal_pre = ideal_lag(found.corr_pre, found.lag_pre, w_r)
    ideal_post = ideal_lag(found.corr_post, found.lag_post, w_r)
    interval = t_post - t_pre + (ideal_post - ideal_pre) * (1 + coarse)
    return {"spec_t_pre_raw": float(t_pre_raw), "spec_t_post_raw": float(t_post_raw),
            "coarse_t_pre": float(t_pre), "coarse_t_post": float(t_post),
            "refined_scale": float(job.scale), "refined_ideal_scale": float(interval / mode.l_nom - 1),
            "refined_t_pre": float(job.t_pre), "refined_t_post": float(job.t_post),
            "refined_t_pre_raw": float(job.raw_pre), "refined_t_post_raw": float(job.raw_post),
            "coarse_scale": float(coarse),
            "refined_align": found.align}


def read_frames(path):
    words = np.loadtxt(path, converters=lambda v: int(v, 16), dtype=np.int64, ndmin=2)
    re, im = (words >> 16) & 0xFFFF, words & 0xFFFF
    return np.where(re >= 1 << 15, re - (1 << 16), re), np.where(im >= 1 << 15, im - (1 << 16), im)


def rescore_case(case, mode):
    """Recomputes the floating-point estimates of an existing case from its frames."""
    truth = json.loads((Path(case) / "truth.json").read_text())
    re, im = read_frames(Path(case) / "frames.hex")
    for index, entry in enumerate(truth):
        first = entry["start"] - LEAD_FB
        last = truth[index + 1]["start"] - LEAD_FB if index + 1 < len(truth) else len(re)
        entry.update(float_estimates(mode, re[first:last], im[first:last]))
        entry["model_t_pre"] += first
    (Path(case) / "truth.json").write_text(json.dumps(truth, indent=1))
    return truth


# A CASE OF SEVERAL TRIALS IN ONE STREAM
def trial_list(count, rng, repeats=1):
    """Each of -1%, 0 and +1% repeats times, then scales drawn uniformly over the range."""
    scales = [s for s in (-0.01, 0.0, 0.01) for _ in range(repeats)]
    scales += list(rng.uniform(-0.01, 0.01, max(count - len(scales), 0)))
    return [float(s) for s in rng.permutation(scales[:count])]


def build_case(out, mode, kind, scales, seed, with_model=True, passband=False):
    """Writes cfg.txt, tbl.txt, frames.hex and truth.json for one simulation."""
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    truth = []
    position = 0
    with open(out / "frames.hex", "w") as frames_file:
        for index, scale in enumerate(scales):
            builder = build_trial_passband if passband else build_trial
            re, im, chosen = builder(mode, kind, float(scale), rng)
            entry = {"trial": index, "kind": kind + ("_passband" if passband else ""),
                     "scale": float(scale), "start": position + LEAD_FB, "fc_hz": mode.fc_hz,
                     "paths": [[round(float(p.delay) * 1e3, 3), round(float(abs(p.gain)), 3), p.fading_depth,
                                round(float(p.fading_hz), 2)] for p in chosen.paths]}
            if with_model:
                entry.update(float_estimates(mode, re, im))
                entry["model_t_pre"] += position
            truth.append(entry)
            words = ((re & 0xFFFF) << 16) | (im & 0xFFFF)
            for row in words:
                frames_file.write(" ".join(f"{int(v):08x}" for v in row) + "\n")
            position += re.shape[0]
    write_config(out, mode, len(scales), position)
    (out / "truth.json").write_text(json.dumps(truth, indent=1))
    return truth


def reference_words(ref):
    re = np.asarray(ref.real, dtype=np.int64) & 0xFF
    im = np.asarray(ref.imag, dtype=np.int64) & 0xFF
    return (im << 8) | re


def write_config(out, mode, trials, frames):
    sweep_raw = int(round(mode.sweep_delay * 256))
    fields = [
        trials, frames, mode.nco_word, mode.cic_ratio, mode.cic_shift, mode.pre_len, mode.post_len,
        int(round(mode.det_theta * 65536)), mode.det_hold, mode.l_nom, mode.post_margin,
        mode.osr.bit_length() - 1, mode.n.bit_length() - 1, int(mode.cp_mode), mode.lg, mode.lpc,
        mode.d0, mode.nblk, mode.rs_taps, sweep_raw, int(mode.signed_index(mode.pilot_k0)),
        mode.pilot_dp.bit_length() - 1, mode.pilot_count, mode.s_max, mode.omp_o.bit_length() - 1,
        int(round(mode.omp_eta * 256)), mode.cfo_start, mode.cfo_step, mode.cfo_count, mode.cfo_refine,
    ]
    if mode.nco_word >= 2 ** 31:
        fields[2] -= 2 ** 32
    (Path(out) / "cfg.txt").write_text(" ".join(str(v) for v in fields) + "\n")
    lines = []
    for table, ref in ((0, mode.tables["pre"]), (1, mode.tables["post"])):
        for index, word in enumerate(reference_words(ref)):
            lines.append(f"{table} 0 {index} {int(word)}")
    (Path(out) / "tbl.txt").write_text(f"{len(lines)}\n" + "\n".join(lines) + "\n")


# RESULTS
def read_results(path):
    """Completions logged by the testbench: status, ratio, t_pre and t_post."""
    rows = []
    for line in Path(path).read_text().splitlines():
        parts = line.split()
        if len(parts) != 4:
            continue
        status, ratio, t_pre, t_post = (int(p, 16) for p in parts)
        rows.append({"status": status, "scale": ratio / 2 ** 32 - 1.0,
                     "t_pre": t_pre / 256, "t_post": t_post / 256})
    return rows


def match(truth, rows, tolerance=1500.0):
    """Pairs each trial with the completion whose t_pre lies nearest its packet start."""
    paired = []
    for entry in truth:
        near = [r for r in rows if abs(r["t_pre"] - entry["start"]) < tolerance]
        paired.append((entry, near))
    return paired


def score(truth, rows):
    """Error of the design and of the model per trial; a missing estimate counts as a miss."""
    table = []
    for entry, near in match(truth, rows):
        design = float("nan")
        status = "missing"
        if len(near) == 1:
            status = "ok" if near[0]["status"] == 0 else f"status{near[0]['status']}"
            if near[0]["status"] == 0:
                design = near[0]["scale"] - entry["scale"]
        elif len(near) > 1:
            status = f"{len(near)}_completions"
        errors = {f"{name}_error": entry.get(f"{name}_scale", float("nan")) - entry["scale"]
                  for name in ("model", "spec", "ideal", "refined")}
        table.append({"trial": entry["trial"], "scale": entry["scale"], "status": status,
                      "design_error": design, **errors,
                      "kind": entry["kind"], "fc_hz": entry["fc_hz"],
                      "paths": entry.get("paths", [])})
    return table


def fraction_within(errors):
    errors = np.asarray(errors, dtype=float)
    if len(errors) == 0:
        return float("nan")
    return float(np.mean(np.abs(np.nan_to_num(errors, nan=1.0)) <= TARGET))


# LONG SWEEP
def build_simulator(build):
    obj = build / "obj"
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "--x-initial", "unique", "--x-assign", "unique", "-CFLAGS", "-O1", "--build-jobs", "2",
           "--top-module", "tb", "-Mdir", str(obj), "-o", "Vtb", "-F", str(TEST_DIR / "test.f")]
    subprocess.run(cmd, cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    return obj / "Vtb"


def run_point(simulator, build, name, mode, kind, scales, seed, passband=False):
    case = build / name
    if case.exists():
        shutil.rmtree(case)
    started = time.time()
    truth = build_case(case, mode, kind, scales, seed, passband=passband)
    built = time.time()
    with open(case / "sim.log", "w") as log:
        subprocess.run([str(simulator), f"+seed={seed}", "+verilator+rand+reset+2",
                        f"+verilator+seed+{seed}"], cwd=case, stdout=log, stderr=subprocess.STDOUT)
    rows = read_results(case / "results.txt") if (case / "results.txt").exists() else []
    table = score(truth, rows)
    print(f"{name}: {len(scales)} trials, stimulus {built - started:.0f} s, "
          f"simulation {time.time() - built:.0f} s", flush=True)
    return table


ESTIMATORS = ("design", "spec", "ideal", "model", "refined")


def summary(table, label):
    """Fraction within the target and the 95th percentile of |error| for every estimator."""
    cells = []
    for name in ESTIMATORS:
        errors = np.abs(np.nan_to_num([row[f"{name}_error"] for row in table], nan=1.0))
        if len(errors):
            cells.append(f"{fraction_within(errors):>6.3f} {np.percentile(errors, 95):>8.1e}")
        else:
            cells.append(f"{'':>15}")
    return f"{label:<26} {len(table):>6} " + " ".join(cells)


# CAUSES
def diagnose_plant(paths=None, fading=True, snr_db=SNR_DB):
    def build(rng, scale):
        chosen = multipath_plant(rng, scale)
        chosen.paths = chosen.paths[:paths]
        for path in chosen.paths:
            path.fading_depth = path.fading_depth if fading else 0.0
        chosen.snr_db[:] = snr_db
        return chosen
    return build


DIAGNOSE_CASES = [("one path, no fading, 80 dB", (1, False, 80.0)),
                  ("one path, no fading, 5 dB", (1, False, SNR_DB)),
                  ("one path, fading, 5 dB", (1, True, SNR_DB)),
                  ("multipath, no fading, 30 dB", (None, False, 30.0)),
                  ("multipath, fading, 30 dB", (None, True, 30.0)),
                  ("multipath, fading, 5 dB", (None, True, SNR_DB))]
DIAGNOSE_NAMES = ("spec", "ideal", "refined", "refined_ideal")


def diagnose_trial(task):
    case, trial, fc_hz, ref_len, nblk, w_r, seed = task
    PLANTS["diagnose"] = diagnose_plant(*DIAGNOSE_CASES[case][1])
    mode = make_mode(fc_hz, ref_len, nblk)
    rng = np.random.default_rng([seed, case, trial])
    scale = 0.01 if trial % 2 else -0.01
    re, im, _ = build_trial(mode, "diagnose", scale, rng)
    found = float_estimates(mode, re, im, w_r)
    return case, [found.get(f"{name}_scale", float("nan")) - scale for name in DIAGNOSE_NAMES]


def diagnose(args):
    """Floating-point estimates at a = +-1% with parts of the plant removed."""
    tasks = [(case, trial, args.fc * 1e3, args.ref_len, args.nblk, args.w_r, args.seed)
             for case in range(len(DIAGNOSE_CASES)) for trial in range(args.diagnose)]
    errors = [[] for _ in DIAGNOSE_CASES]
    with multiprocessing.get_context("fork").Pool(args.processes) as pool:
        for case, row in pool.imap(diagnose_trial, tasks, chunksize=2):
            errors[case].append(row)
    title = f"plant at a = +-1%, fc {args.fc:g} kHz, L {args.ref_len}"
    lines = [f"{title:<30} " + " ".join(f"{name + ' (max)':>22}" for name in DIAGNOSE_NAMES)]
    for (label, _), rows in zip(DIAGNOSE_CASES, errors):
        rows = np.abs(np.nan_to_num(np.array(rows), nan=1.0))
        cells = [f"{fraction_within(rows[:, i]):>12.2f} {rows[:, i].max():>9.1e}"
                 for i in range(len(DIAGNOSE_NAMES))]
        lines.append(f"{label:<30} " + " ".join(cells))
    return "\n".join(lines)


# FLOATING-POINT SWEEP
MODEL_POINTS = {
    "fc140k_a-1": (140e3, "multipath", -0.01),
    "fc140k_a0": (140e3, "multipath", 0.0),
    "fc140k_a+1": (140e3, "multipath", 0.01),
    "fc10k_a-1": (10e3, "multipath", -0.01),
    "fc10k_a0": (10e3, "multipath", 0.0),
    "fc10k_a+1": (10e3, "multipath", 0.01),
    "fc140k_two_path": (140e3, "two_path", None),
}
EXTRA_POINTS = {
    "fc140k_two_path_steady": (140e3, "two_path_steady", None),
}
MODEL_ESTIMATORS = ("spec", "ideal", "refined", "refined_ideal")


def path_index(entry, t, mode, scale, end):
    """Path whose arrival at hydrophone 0 lies nearest t at the preamble or the postamble."""
    arrivals = [LEAD_FB + delay * 1e-3 * mode.fb + (mode.l_nom * (1 + scale) if end == "post" else 0)
                for delay, *_ in entry["paths"]]
    return int(np.argmin(np.abs(np.array(arrivals) - t)))


def model_trial(task):
    name, trial, scale, seed, ref_len, nblk, w_r, options = task
    REFINE_OPTIONS.clear()
    REFINE_OPTIONS.update(options)
    points = {**MODEL_POINTS, **EXTRA_POINTS}
    fc_hz, kind, _ = points[name]
    mode = make_mode(fc_hz, ref_len, nblk)
    rng = np.random.default_rng([seed, list(points).index(name), trial])
    re, im, chosen = build_trial(mode, kind, scale, rng)
    entry = {"point": name, "trial": trial, "scale": scale,
             "paths": [[round(float(p.delay) * 1e3, 3), round(float(abs(p.gain)), 3), p.fading_depth,
                        round(float(p.fading_hz), 2)] for p in chosen.paths]}
    found = float_estimates(mode, re, im, w_r)
    for estimator in MODEL_ESTIMATORS:
        entry[f"{estimator}_error"] = found.get(f"{estimator}_scale", float("nan")) - scale
    entry["align"] = found.get("refined_align")

    # path taken at each end, with the true sweep bias taken out of the coarse peaks
    if "refined_t_pre" in found:
        bias = mode.sweep_delay * scale
        entry["coarse_paths"] = [path_index(entry, found["spec_t_pre_raw"] - bias, mode, scale, "pre"),
                                 path_index(entry, found["spec_t_post_raw"] - bias, mode, scale, "post")]
        bias = mode.sweep_delay * (scale - found["coarse_scale"])
        entry["refined_paths"] = [
            path_index(entry, found["refined_t_pre_raw"] - bias, mode, scale, "pre"),
            path_index(entry, found["refined_t_post_raw"] - bias, mode, scale, "post")]
        entry["refined_t_pre_error"] = found["refined_t_pre"] - LEAD_FB
    return entry


def split_paths(rows, key):
    return sum(1 for row in rows if key in row and row[key][0] != row[key][1])


def model_summary(rows, label):
    cells = []
    for name in MODEL_ESTIMATORS:
        errors = np.abs(np.nan_to_num([row[f"{name}_error"] for row in rows], nan=1.0))
        cells.append(f"{fraction_within(errors):>6.3f} {np.percentile(errors, 95):>8.1e}")
    return (f"{label:<26} {len(rows):>6} " + " ".join(cells)
            + f" {split_paths(rows, 'coarse_paths'):>7} {split_paths(rows, 'refined_paths'):>7}")


def model_sweep(args):
    """Every sweep point on the floating-point coarse and refined estimates, in parallel."""
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    selected = args.points.split(",") if args.points else list(MODEL_POINTS)
    rng = np.random.default_rng(args.seed)
    options = json.loads(args.refine_options) if args.refine_options else {}
    tasks = []
    for name in selected:
        fixed = {**MODEL_POINTS, **EXTRA_POINTS}[name][2]
        count = args.two_path if fixed is None else args.trials
        scales = trial_list(count, rng, repeats=count // 10) if fixed is None else [fixed] * count
        tasks += [(name, trial, scale, args.seed, args.ref_len, args.nblk, args.w_r, options)
                  for trial, scale in enumerate(scales)]
    started = time.time()
    tables = {name: [] for name in selected}
    with multiprocessing.get_context("fork").Pool(args.processes) as pool:
        for done, entry in enumerate(pool.imap_unordered(model_trial, tasks, chunksize=4), 1):
            tables[entry["point"]].append(entry)
            if done % 100 == 0:
                print(f"{done} of {len(tasks)} trials, {time.time() - started:.0f} s", flush=True)
    for rows in tables.values():
        rows.sort(key=lambda row: row["trial"])

    mode = make_mode(140e3, args.ref_len, args.nblk)
    lines = [f"references: hyperbolic sweeps of {args.ref_len} samples over "
             f"{SWEEP_FRACTION * mode.fb:.0f} Hz, "
             f"nblk {args.nblk}, L_nom {mode.l_nom}, W_r {args.w_r}, seed {args.seed}, {options or ''} "
             f"{time.time() - started:.0f} s on {args.processes} processes",
             "fraction of trials within 2e-5 and p95 of |error|; "
             "split: trials with the two ends on different paths",
             f"{'point':<26} {'trials':>6} "
             + " ".join(f"{name + ' (p95)':>15}" for name in MODEL_ESTIMATORS)
             + f" {'split coarse':>7} {'refined':>7}"]
    for name, rows in tables.items():
        lines.append(model_summary(rows, name))
    for carrier in ("fc140k", "fc10k"):
        rows = [row for name in tables if name.startswith(carrier + "_a") for row in tables[name]]
        if rows:
            lines.append(model_summary(rows, f"{carrier}, a = -1%, 0, +1%"))
    lines.append("")
    lines.append("refined outside the target (point, trial, scale, errors of "
                 + ", ".join(MODEL_ESTIMATORS) + ", paths taken coarse and refined, "
                 "paths as delay ms, amplitude, fading depth, spread Hz):")
    for name, rows in tables.items():
        for row in rows:
            if not abs(np.nan_to_num(row["refined_error"], nan=1.0)) <= TARGET:
                lines.append(f"  {name} {row['trial']} {row['scale']:+.6f} "
                             + " ".join(f"{row[est + '_error']:+.2e}" for est in MODEL_ESTIMATORS)
                             + f" {row.get('coarse_paths')} {row.get('refined_paths')} {row['paths']}")
    text = "\n".join(lines)
    print(text)
    (build / "model_summary.txt").write_text(text + "\n")
    (build / "model_trials.json").write_text(json.dumps(tables, indent=1))


# RTL SWEEP
def design_sweep(args):
    """The detector and sequencer in simulation, each trial also estimated in floating point."""
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    simulator = None if args.rescore else build_simulator(build)
    rng = np.random.default_rng(args.seed)

    points = {
        "fc140k": (140e3, "multipath", args.trials, False),
        "fc10k": (10e3, "multipath", args.trials, False),
        "fc140k_two_path": (140e3, "two_path", args.two_path, False),
        "fc140k_passband": (140e3, "multipath", args.passband, True),
    }
    selected = args.points.split(",") if args.points else list(points)
    tables = {}
    for name in selected:
        fc, kind, count, passband = points[name]
        if count == 0:
            continue
        mode = make_mode(fc, args.ref_len, args.nblk)
        scales = trial_list(count, rng, repeats=count // 10)
        rows = []
        for run, first in enumerate(range(0, count, args.per_run)):
            chunk = scales[first:first + args.per_run]
            if args.rescore:
                case = build / f"{name}_{run}"
                table = score(rescore_case(case, mode), read_results(case / "results.txt"))
            else:
                table = run_point(simulator, build, f"{name}_{run}", mode, kind, chunk,
                                  args.seed * 1000 + list(points).index(name) * 100 + run, passband)
            for row in table:
                row["trial"] += first
            rows += table
        tables[name] = rows

    lines = [f"{'point':<26} {'trials':>6} " + " ".join(f"{name + ' (p95)':>15}" for name in ESTIMATORS)]
    for name, rows in tables.items():
        lines.append(summary(rows, name))
    main_rows = tables.get("fc140k", []) + tables.get("fc10k", [])
    lines.append(summary(main_rows, "multipath, both carriers"))
    for scale in (-0.01, 0.0, 0.01):
        picked = [r for r in main_rows if r["scale"] == scale]
        lines.append(summary(picked, f"multipath, a = {scale:+.0%}"))
    lines.append("")
    lines.append("trials outside the target (point, trial, scale, status, errors of "
                 + ", ".join(ESTIMATORS) + ", paths as delay ms, amplitude, fading depth, spread Hz):")
    for name, rows in tables.items():
        for row in rows:
            if not abs(np.nan_to_num(row["design_error"], nan=1.0)) <= TARGET:
                lines.append(f"  {name} {row['trial']} {row['scale']:+.6f} {row['status']} "
                             + " ".join(f"{row[est + '_error']:+.2e}" for est in ESTIMATORS)
                             + f" {row['paths']}")
    text = "\n".join(lines)
    print(text)
    (build / "summary.txt").write_text(text + "\n")
    (build / "trials.json").write_text(json.dumps(tables, indent=1))


def main():
    parser = argparse.ArgumentParser(
        description="Doppler scale trials on the floating-point receiver and the RTL")
    parser.add_argument("--trials", type=int, default=200, help="multipath trials per point")
    parser.add_argument("--two-path", type=int, default=200, help="two-path trials")
    parser.add_argument("--passband", type=int, default=10,
                        help="trials through the passband plant (--design)")
    parser.add_argument("--per-run", type=int, default=20, help="trials per simulation (--design)")
    parser.add_argument("--points", default="", help="comma-separated subset of the sweep points")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--processes", type=int, default=3)
    parser.add_argument("--ref-len", type=int, default=REF_LEN, help="length of both references")
    parser.add_argument("--nblk", type=int, default=NBLK, help="blocks in the 0.5 s packet")
    parser.add_argument("--w-r", type=int, default=W_R, help="refinement window, 0 for none")
    parser.add_argument("--refine-options", default="", help="JSON of refine_profile options to try")
    parser.add_argument("--fc", type=float, default=140.0, help="carrier in kHz (--diagnose)")
    parser.add_argument("--build", default=str(ROOT / "build" / "doppler"))
    parser.add_argument("--design", action="store_true",
                        help="run the detector and sequencer RTL on the trials instead")
    parser.add_argument("--rescore", action="store_true",
                        help="recompute the floating-point estimates of the cases already "
                        "simulated (--design)")
    parser.add_argument("--diagnose", type=int, default=0,
                        help="only run this many floating-point trials per plant variant")
    args = parser.parse_args()

    if args.diagnose:
        print(diagnose(args))
    elif args.design:
        design_sweep(args)
    else:
        model_sweep(args)


if __name__ == "__main__":
    main()
