from dataclasses import dataclass, field

import numpy as np
from scipy import signal

ADC_BITS = 24
ADC_MAX = 2 ** (ADC_BITS - 1) - 1


@dataclass
class Path:
    delay: float              # seconds, relative to the first path at hydrophone 0
    gain: complex
    scale: float              # time dilation a of this path
    fading_hz: float = 0.0    # surface-scatter Doppler spread
    fading_depth: float = 0.0 # power fraction of the scattered part


@dataclass
class Plant:
    paths: list
    snr_db: np.ndarray        # in-band SNR per hydrophone
    spacing_s: float = 0.2e-6 # extra delay per hydrophone along the array
    dead: list = field(default_factory=list)
    clipping: list = field(default_factory=list)
    noise_slope: float = -1.7 # ambient PSD slope, decades of power per decade of frequency
    level_dbfs: float = -30.0


def fractional_read(x, positions, taps=16):
    """Band-limited read of x at fractional sample positions, zero outside."""
    base = np.floor(positions).astype(np.int64)
    frac = positions - base
    offsets = np.arange(-taps // 2 + 1, taps // 2 + 1)
    index = base[:, None] + offsets[None, :]
    dist = frac[:, None] - offsets[None, :]
    window = np.kaiser(taps + 1, 8.0)
    kernel = np.sinc(dist) * np.interp(dist, np.arange(-taps // 2, taps // 2 + 1), window)
    valid = (index >= 0) & (index < len(x))
    samples = np.where(valid, x[np.clip(index, 0, len(x) - 1)], 0)
    return np.sum(samples * kernel, axis=1)


def fading_process(rng, length, rate_hz, spread_hz, terms=16):
    """Unit-power complex Gaussian-like process by a sum of sinusoids."""
    if spread_hz <= 0:
        return np.zeros(length, dtype=complex)
    t = np.arange(length) / rate_hz
    angles = rng.uniform(0, 2 * np.pi, terms)
    phases = rng.uniform(0, 2 * np.pi, terms)
    freqs = spread_hz * np.cos(angles)
    return np.sum(np.exp(1j * (2 * np.pi * np.outer(t, freqs) + phases)), axis=1) / np.sqrt(terms)


def colored_noise(rng, length, fs, fc, bw, slope):
    """Ambient noise with a power-law PSD, scaled to unit power inside fc +- bw/2."""
    white = rng.standard_normal(length)
    spec = np.fft.rfft(white)
    freqs = np.fft.rfftfreq(length, 1 / fs)
    shape = np.maximum(freqs, 1e3) ** (slope / 2)
    spec *= shape
    noise = np.fft.irfft(spec, length)
    band = (freqs >= fc - bw / 2) & (freqs <= fc + bw / 2)
    in_band = np.sum(np.abs(spec[band]) ** 2) * 2 / length ** 2
    return noise / np.sqrt(in_band)


def propagate(mode, plant, baseband_fb, start_s, total_frames, rng):
    """Passband pressure at every hydrophone, float, one row per ADC sample."""
    factor = 2 * mode.cic_ratio
    taps = signal.firwin(24 * factor + 1, 1 / factor, window=("kaiser", 9.0)) * factor
    tx_fs = signal.resample_poly(baseband_fb, factor, 1, window=taps)
    fc = mode.fc_hz
    fs = mode.fs
    t = np.arange(total_frames) / fs
    channels = len(plant.snr_db)
    out = np.zeros((total_frames, channels))
    for h in range(channels):
        for path in plant.paths:
            delay = start_s + path.delay + h * plant.spacing_s
            u = (t - delay) / (1 + path.scale)       # transmit time in seconds
            active = (u > -1e-3) & (u < len(tx_fs) / fs + 1e-3)
            if not np.any(active):
                continue
            idx = np.flatnonzero(active)
            s = fractional_read(tx_fs, u[idx] * fs)
            gain = path.gain
            if path.fading_depth > 0:
                fade = fading_process(rng, len(idx), fs, path.fading_hz)
                gain = gain * (np.sqrt(1 - path.fading_depth) + np.sqrt(path.fading_depth) * fade)
            out[idx, h] += np.real(gain * s * np.exp(2j * np.pi * fc * u[idx]))
    return out


def add_noise_and_quantize(mode, plant, clean, reference_power, rng):
    """Noise at the set in-band SNR per hydrophone, then the 24-bit ADC."""
    frames, channels = clean.shape
    full_scale = ADC_MAX * 10 ** (plant.level_dbfs / 20) / np.sqrt(reference_power)
    adc = np.zeros((frames, channels), dtype=np.int64)
    noisy = np.zeros_like(clean)
    for h in range(channels):
        noise = colored_noise(rng, frames, mode.fs, mode.fc_hz, mode.bw, plant.noise_slope)
        noise *= np.sqrt(reference_power * 10 ** (-plant.snr_db[h] / 10))
        noisy[:, h] = clean[:, h] + noise
        gain = full_scale * (40.0 if h in plant.clipping else 1.0)
        if h in plant.dead:
            gain = 0.0
        adc[:, h] = np.clip(np.round(noisy[:, h] * gain), -ADC_MAX - 1, ADC_MAX)
    return adc


def default_plant(scale=0.005, channels=8, snr_db=12.0, paths=4, rng=None, guard_s=None):
    """Sparse multipath with the first path strongest and the rest inside guard_s."""
    rng = rng or np.random.default_rng(1)
    guard_s = guard_s or 0.4e-3
    delays = np.concatenate([[0.0], np.sort(rng.uniform(0.1, 1.0, paths - 1)) * guard_s])
    gains = np.concatenate([[1.0], rng.uniform(0.3, 0.6, paths - 1)])
    phases = rng.uniform(0, 2 * np.pi, paths)
    result = []
    for i in range(paths):
        result.append(Path(delay=delays[i], gain=gains[i] * np.exp(1j * phases[i]),
                           scale=scale + (0 if i == 0 else rng.uniform(-5e-5, 5e-5)),
                           fading_hz=0.0 if i == 0 else 2.0,
                           fading_depth=0.0 if i == 0 else 0.3))
    return Plant(paths=result, snr_db=np.full(channels, snr_db))
