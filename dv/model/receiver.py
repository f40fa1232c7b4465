from dataclasses import dataclass, field

import numpy as np
from scipy import signal

from mode import BITS_PER_SYMBOL, CIC_ORDER, RS_PHASES, cic_fine_gain
from transmitter import constellation, qpsk_pilot

ADC_FULL_SCALE = 2.0 ** 23
FINE_STEPS = 16
TIME_FRAC = 256


# DOWNCONVERSION
def ddc(mode, adc):
    """NCO mix, CIC and FIR decimation to complex baseband at fb, full scale 1.0. The CIC keeps
    the gain R^5 / 2^cic_shift of the device's shift, and the host taps correct it."""
    frames = adc.shape[0]
    phase = (np.arange(frames, dtype=np.uint64) * np.uint64(mode.nco_word)) & np.uint64(0xFFFFFFFF)
    lo = np.exp(-2j * np.pi * phase.astype(float) / 2 ** 32)
    mixed = adc.astype(float) / ADC_FULL_SCALE * lo[:, None]

    ratio = mode.cic_ratio
    if ratio > 1:
        box = np.ones(ratio) / ratio
        kernel = box
        for _ in range(CIC_ORDER - 1):
            kernel = np.convolve(kernel, box)
        mixed = signal.lfilter(kernel, 1.0, mixed, axis=0)[ratio - 1::ratio]
        mixed /= cic_fine_gain(mode)
    fir = mode.tables["fir"]
    return signal.lfilter(fir, 1.0, mixed, axis=0)[1::2]


# DETECTION
def correlate(x, ref):
    """c(n) = sum_l x[n + l] conj(ref[l]) and the window energy over len(ref)."""
    length = len(ref)
    c = signal.fftconvolve(x, np.conj(ref[::-1]), mode="full")[length - 1:]
    power = np.concatenate([[0.0], np.cumsum(np.abs(x) ** 2)])
    energy = power[np.minimum(np.arange(len(x)) + length, len(x))] - power[:len(x)]
    return c, energy


def band_limited(values, positions, taps=32):
    base = np.floor(positions).astype(int)
    offsets = np.arange(-taps // 2 + 1, taps // 2 + 1)
    index = base[:, None] + offsets[None, :]
    dist = (positions - base)[:, None] - offsets[None, :]
    kernel = np.sinc(dist) * np.kaiser(taps + 2, 6.0)[1:-1][None, :]
    index = np.clip(index, 0, len(values) - 1)
    return np.sum(values[index] * kernel, axis=1)


def fine_peak(c, peak):
    """Peak time in the detector's way: c(peak - 4) to c(peak + 4), zero outside the stream,
    through the 8-tap fractional-delay taps at 1/16 sample, and the parabola in 1/256 sample."""
    import refine
    index = np.arange(peak - refine.SNAPSHOT, peak + refine.SNAPSHOT + 1)
    inside = (index >= 0) & (index < len(c))
    snapshot = np.where(inside, c[np.clip(index, 0, len(c) - 1)], 0)
    return peak + refine.fine_offset(refine.fine_grid(snapshot[None, :])) / TIME_FRAC


def band_limited_peak(c, peak):
    """Peak to 1/16 sample by band-limited interpolation, then a parabola on that grid."""
    offsets = np.arange(-FINE_STEPS, FINE_STEPS + 1) / FINE_STEPS
    mag = np.abs(band_limited(c, peak + offsets)) ** 2
    best = int(np.clip(np.argmax(mag), 1, len(mag) - 2))
    left, mid, right = mag[best - 1], mag[best], mag[best + 1]
    denom = left - 2 * mid + right
    delta = 0.5 * (left - right) / denom if denom != 0 else 0.0
    return peak + offsets[best] + delta / FINE_STEPS


def find_peak(c, energy, ref_energy, theta, hold, start, stop):
    """First threshold crossing in [start, stop) and the |c|^2 maximum in the hold window."""
    start = max(int(np.ceil(start)), 0)
    stop = min(int(np.floor(stop)), len(c))
    if stop <= start:
        return None
    metric = np.abs(c[start:stop]) ** 2 / np.maximum(energy[start:stop] * ref_energy, 1e-300)
    hits = np.flatnonzero(metric >= theta)
    if len(hits) == 0:
        return None
    first = hits[0]
    return start + first + int(np.argmax(metric[first:first + hold]))


@dataclass
class Detection:
    t_pre: float
    t_post: float            # nan when the postamble was missed
    status: str


def detect(mode, bb, window_preambles=False):
    """Every packet in the stream, preamble then postamble in its Doppler window.

    With window_preambles, the preamble search goes on from the opening of a window that
    closed without a postamble, as the detector correlates both references inside it."""
    mask = [c for c in range(bb.shape[1]) if (mode.det_mask >> c) & 1]
    x = bb[:, mask].sum(axis=1)
    pre, post = mode.tables["pre"], mode.tables["post"]
    c_pre, e_pre = correlate(x, pre)
    c_post, e_post = correlate(x, post)
    e_ref_pre = np.sum(np.abs(pre) ** 2)
    e_ref_post = np.sum(np.abs(post) ** 2)
    found = []
    cursor = 0
    limit = len(x) - max(mode.pre_len, mode.post_len)
    while cursor < limit:
        peak = find_peak(c_pre, e_pre, e_ref_pre, mode.det_theta, mode.det_hold, cursor, limit)
        if peak is None:
            break
        t_pre = fine_peak(c_pre, peak)
        low = t_pre + 0.99 * mode.l_nom - mode.post_margin
        high = t_pre + 1.01 * mode.l_nom + mode.post_margin
        peak_post = find_peak(c_post, e_post, e_ref_post, mode.det_theta, mode.det_hold, low, high + 1)
        if peak_post is None:
            found.append(Detection(t_pre, np.nan, "no_postamble"))
            cursor = int(low) if window_preambles else int(high) + 1
            continue
        t_post = fine_peak(c_post, peak_post)
        found.append(Detection(t_pre, t_post, "ok"))
        cursor = int(low)
        # The next preamble search starts inside the postamble window, so skip the
        # preamble correlator's response to this packet's own postamble.
        cursor = max(cursor, peak_post + mode.det_hold)
    return found


def doppler_scale(mode, t_pre, t_post):
    """a = M / L_nom - 1 from the measured peaks."""
    return (t_post - t_pre) / mode.l_nom - 1


def job_time(t):
    """A time of the sequencer's job record, rounded to 1/256 sample."""
    return np.floor(t * 256 + 0.5) / 256


def corrected_time(mode, t, scale):
    """Peak time with the chirp's shift per unit scale taken out, as the job record holds it."""
    return job_time(t - mode.sweep_delay * scale)


def block_start(mode, t_pre_job, scale):
    """Input position of the job's first output, rs_start, from the corrected t_pre."""
    return t_pre_job + (mode.d0 - mode.osr * mode.lpc) * (1 + scale)


def first_read(mode, position):
    """First ring frame that the resampler reads for an output at position, negative when it
    would lie below frame 0."""
    return int(np.floor(position)) - (mode.rs_taps - 1) // 2


# RESAMPLING
def proto_value(mode, offset):
    """Continuous prototype at offset input samples, by linear interpolation between phases."""
    proto = mode.tables["rs_proto"]
    position = offset * RS_PHASES + mode.rs_taps * RS_PHASES / 2
    inside = (position >= 0) & (position <= len(proto) - 1)
    base = np.clip(np.floor(position).astype(int), 0, len(proto) - 2)
    frac = position - base
    value = proto[base] * (1 - frac) + proto[base + 1] * frac
    return np.where(inside, value, 0.0)


def resample(mode, x, positions):
    """Polyphase interpolation of the rows of x at fractional input positions."""
    taps = mode.rs_taps
    base = np.floor(positions).astype(np.int64)
    offsets = np.arange(-taps // 2 + 1, taps // 2 + 1)
    index = base[:, None] + offsets[None, :]
    weights = proto_value(mode, positions[:, None] - index)
    valid = (index >= 0) & (index < x.shape[0])
    samples = x[np.clip(index, 0, x.shape[0] - 1)]
    samples = np.where(valid[..., None], samples, 0)
    return np.einsum("nt,ntc->nc", weights, samples)


def carrier_doppler_in(mode, scale):
    """Carrier Doppler left in the baseband, cycles per fb sample (negative for a > 0)."""
    return -scale / (1 + scale) * mode.fc_exact / mode.fb


def resample_job(mode, bb, t_pre, scale):
    """Take the carrier Doppler out at fb, then resample the job's windows to rate B."""
    count = mode.nblk * (mode.n + mode.lg)
    n = np.arange(count)
    positions = t_pre + (mode.d0 + mode.osr * (n - mode.lpc)) * (1 + scale)
    first = max(int(np.floor(positions[0])) - mode.rs_taps, 0)
    last = min(int(np.ceil(positions[-1])) + mode.rs_taps, bb.shape[0])
    origin = int(np.floor(t_pre))
    ramp = np.exp(-2j * np.pi * carrier_doppler_in(mode, scale) * (np.arange(first, last) - origin))
    rotated = bb[first:last] * ramp[:, None]
    return resample(mode, rotated, positions - first)


# RESIDUAL CFO AND DEMODULATION
def fold(mode, window):
    n, lg = mode.n, mode.lg
    if mode.cp_mode:
        return window[lg:lg + n]
    body = window[:n].copy()
    body[:lg] += window[n:n + lg]
    return body


def demodulate(mode, window, offset):
    """FFT of one block window after removing offset subcarriers of CFO."""
    rot = np.exp(-2j * np.pi * offset * np.arange(window.shape[0]) / mode.n)
    return np.fft.fft(fold(mode, window * rot[:, None]), axis=0)


def null_energy(mode, window, offset, nulls):
    return float(np.sum(np.abs(demodulate(mode, window, offset)[nulls]) ** 2))


def cfo_search(mode, window, nulls):
    """Grid over the host candidates, then a Fibonacci search to 1/256 subcarrier.

    Offsets are integers in 1/256 subcarrier. The grid best is the first interior point of the
    bracket, and the search ends at a bracket of 5, so the result is within 1/256 subcarrier of
    the bracketed minimum."""
    fib = [0, 1]
    while len(fib) < 16:
        fib.append(fib[-1] + fib[-2])
    step = mode.cfo_step
    energies = {}

    def energy(e):
        if e not in energies:
            energies[e] = null_energy(mode, window, e / 256, nulls)
        return energies[e]

    grid = [mode.cfo_start + step * c for c in range(max(mode.cfo_count, 1))]
    costs = [energy(e) for e in grid]
    best = int(np.argmin(costs))
    chosen, chosen_energy = grid[best], costs[best]
    if mode.cfo_refine > 0 and step > 0:
        k = min(j for j in range(5, len(fib)) if fib[j - 2] >= step)
        centre = chosen
        low = centre - fib[k - 2]
        x1, f1 = centre, chosen_energy
        x2 = centre + fib[k - 3]
        f2 = energy(x2)
        points = [x2]
        while len(points) < mode.cfo_refine and k >= 6:
            left = f1 <= f2
            if left:
                x2, f2 = x1, f1
                x1 = new = low + fib[k - 3]
            else:
                low, x1, f1 = x1, x2, f2
                x2 = new = low + fib[k - 2]
            k -= 1
            value = np.inf
            if centre - step <= new <= centre + step:
                value = energy(new)
                points.append(new)
            if left:
                f1 = value
            else:
                f2 = value
        for e in points:
            if energies[e] < chosen_energy:
                chosen, chosen_energy = e, energies[e]
    return chosen / 256, best


# OMP CHANNEL ESTIMATION
def omp(mode, pilots, noise_var):
    """Double-precision OMP over the comb; returns delays in samples and complex gains."""
    k_signed = mode.pilot_signed()
    delays = np.arange(mode.lg * mode.omp_o + 1) / mode.omp_o
    atoms = np.exp(-2j * np.pi * np.outer(k_signed, delays) / mode.n)
    residual = pilots.copy()
    chosen = []
    energy = [float(np.vdot(residual, residual).real)]
    threshold = mode.omp_eta * mode.pilot_count * noise_var
    gains = np.zeros(0, dtype=complex)
    while len(chosen) < mode.s_max and energy[-1] >= threshold:
        corr = np.abs(atoms.conj().T @ residual)
        corr[chosen] = -1
        chosen.append(int(np.argmax(corr)))
        basis = atoms[:, chosen]
        gains, *_ = np.linalg.lstsq(basis, pilots, rcond=None)
        residual = pilots - basis @ gains
        energy.append(float(np.vdot(residual, residual).real))
    return delays[chosen], gains, energy


def frequency_response(mode, delays, gains):
    k_signed = mode.signed_index(np.arange(mode.n))
    return np.exp(-2j * np.pi * np.outer(k_signed, delays) / mode.n) @ gains


# COMBINING AND DEMAPPING
def max_log_llr(x, den, modulation):
    """den * (d1 - d0) per bit, positive for bit 0, bits of a symbol in transmit order."""
    points = constellation(modulation)
    width = BITS_PER_SYMBOL[modulation]
    dist = np.abs(x[:, None] - points[None, :]) ** 2
    llr = np.zeros((len(x), width))
    words = np.arange(len(points))
    for b in range(width):
        ones = ((words >> (width - 1 - b)) & 1) == 1
        llr[:, b] = dist[:, ones].min(axis=1) - dist[:, ~ones].min(axis=1)
    return (llr * den[:, None]).reshape(-1)


def saturate_llr(values, gain):
    return np.clip(np.round(values * gain), -127, 127).astype(int)


@dataclass
class PacketResult:
    t_pre: float
    t_post: float
    scale: float
    status: str
    chan_mask: int
    cfo: list = field(default_factory=list)
    noise: list = field(default_factory=list)       # [blk][ch]
    cir: list = field(default_factory=list)         # [blk][ch] (delays, gains)
    h: list = field(default_factory=list)           # [blk] array n x ch
    y: list = field(default_factory=list)           # [blk] array n x ch
    equalized: list = field(default_factory=list)   # [blk] data symbols
    llr_float: np.ndarray = None
    llr: np.ndarray = None
    post_snr_db: float = float("nan")
    omp_energy: list = field(default_factory=list)
    # Refinement pass. t_pre and t_post above stay before the sweep correction, so that
    # corrected_time(t_pre, scale) is the block start's time also for a refined packet.
    refine: str = ""                   # "ok", "no_peak" (one REFINE_NO_PEAK count), or no pass
    coarse_scale: float = float("nan")
    job_t_pre: float = float("nan")    # the job record's times, as the completion reports them
    job_t_post: float = float("nan")


def overrun_packet(mode, t_pre, t_post, chan_mask, scale):
    """A job whose first block would read below frame 0. It completes OVERRUN with its record
    and no block, so it has no LLRs."""
    result = PacketResult(t_pre, t_post, scale, "overrun", chan_mask)
    result.coarse_scale = scale
    result.job_t_pre = corrected_time(mode, t_pre, scale)
    result.job_t_post = corrected_time(mode, t_post, scale)
    return result


def process_packet(mode, bb, t_pre, t_post, chan_mask, tx_symbols=None, scale=None, start_rule=True):
    """Packet half: resample, CFO, FFT, OMP, MMSE combining and LLRs.

    With start_rule a job whose first block would read below frame 0 ends OVERRUN. The caller
    turns it off when it has already decided the rule on the job record."""
    if scale is None:
        scale = doppler_scale(mode, t_pre, t_post)
    job_t_pre = corrected_time(mode, t_pre, scale)
    if start_rule and first_read(mode, block_start(mode, job_t_pre, scale)) < 0:
        return overrun_packet(mode, t_pre, t_post, chan_mask, scale)
    result = PacketResult(t_pre, t_post, scale, "ok", chan_mask)
    channels = [c for c in range(bb.shape[1]) if (chan_mask >> c) & 1]
    resampled = resample_job(mode, bb[:, channels], job_t_pre, scale)
    nulls = mode.null_bins()
    data = mode.data_bins()
    pilots = mode.pilot_bins()
    pilot_ref = qpsk_pilot(mode.pilot_symbols())
    span = mode.n + mode.lg
    llr_all, err_power, sig_power = [], 0.0, 0.0
    for blk in range(mode.nblk):
        window = resampled[blk * span:(blk + 1) * span]
        offset, _ = cfo_search(mode, window, nulls)
        y = demodulate(mode, window, offset)
        noise = np.mean(np.abs(y[nulls]) ** 2, axis=0)
        h = np.zeros_like(y)
        cirs, energies = [], []
        for i in range(len(channels)):
            delays, gains, energy = omp(mode, y[pilots, i] / pilot_ref, noise[i])
            h[:, i] = frequency_response(mode, delays, gains)
            cirs.append((delays, gains))
            energies.append(energy)
        num = np.sum(np.conj(h[data]) * y[data] / noise, axis=1)
        den = np.sum(np.abs(h[data]) ** 2 / noise, axis=1)
        x = num / den
        llr_all.append(max_log_llr(x, den, mode.modulation))
        if tx_symbols is not None:
            err_power += np.sum(np.abs(x - tx_symbols[blk][data]) ** 2)
            sig_power += np.sum(np.abs(tx_symbols[blk][data]) ** 2)
        result.cfo.append(offset)
        result.noise.append(noise)
        result.cir.append(cirs)
        result.h.append(h)
        result.y.append(y)
        result.equalized.append(x)
        result.omp_energy.append(energies)
    result.llr_float = np.concatenate(llr_all)
    result.llr = saturate_llr(result.llr_float, mode.llr_gain)
    if tx_symbols is not None and err_power > 0:
        result.post_snr_db = 10 * np.log10(sig_power / err_power)
    result.coarse_scale = scale
    result.job_t_pre = job_t_pre
    result.job_t_post = corrected_time(mode, t_post, scale)
    return result


def refined_packet(mode, bb, det, chan_mask, tx_symbols=None):
    """The packet half after the sequencer's refinement pass, when the mode enables it."""
    import refine
    if not mode.refine_enable:
        return process_packet(mode, bb, det.t_pre, det.t_post, chan_mask, tx_symbols)
    times = refine.sequencer_pass(mode, bb, det.t_pre, det.t_post, chan_mask)
    shift = mode.sweep_delay * times.scale
    if times.overrun:
        result = overrun_packet(mode, times.t_pre + shift, times.t_post + shift, chan_mask, times.scale)
    else:
        result = process_packet(mode, bb, times.t_pre + shift, times.t_post + shift, chan_mask,
                                tx_symbols, scale=times.scale, start_rule=False)
    result.refine = "" if times.status == "none" else times.status
    result.coarse_scale = times.coarse_scale
    result.job_t_pre, result.job_t_post = times.t_pre, times.t_post
    return result


def receive(mode, adc, tx_symbols=None, chan_mask=None):
    """Every packet found in the ADC samples, each run through the packet half."""
    bb = ddc(mode, adc)
    mask = mode.hydro_mask if chan_mask is None else chan_mask
    results = []
    for i, det in enumerate(detect(mode, bb)):
        if det.status != "ok":
            results.append(PacketResult(det.t_pre, det.t_post, 0.0, det.status, mask))
            continue
        symbols = tx_symbols[i] if tx_symbols is not None and i < len(tx_symbols) else None
        results.append(refined_packet(mode, bb, det, mask, symbols))
    return bb, results


# SWEEP BIAS OF THE CHIRP PEAKS
def sweep_delay(mode, scale=2e-3):
    """Shift of the preamble peak per unit scale, from the reference alone."""
    ref = mode.tables["pre"]
    pad = np.concatenate([np.zeros(64), ref, np.zeros(64)])
    t = (np.arange(len(pad)) - 64) / (1 + scale)
    dilated = band_limited(pad, t + 64) * np.exp(
        2j * np.pi * carrier_doppler_in(mode, scale) * np.arange(len(pad)))
    c, energy = correlate(dilated, ref)
    metric = np.abs(c) ** 2 / np.maximum(energy, 1e-300)
    peak = int(np.argmax(metric[:len(pad) - len(ref)]))
    return (band_limited_peak(c, peak) - 64) / scale
