from dataclasses import dataclass

import numpy as np
from scipy import signal

import mode as modes
import receiver

FINE_STEPS = 16
FD_TAPS = 8
FD_FRAC = 14
SNAPSHOT = 4               # lags kept on each side of a chosen peak
ALIGN_FLOOR = 0.25         # of the peak amplitude, under the alignment


# HYPERBOLIC SWEEPS
hfm_reference = modes.hfm_reference
hfm_sweep_delay = modes.hfm_sweep_delay


# FINE TIMING
def fd_table(quantized=True):
    """8-tap Blackman-windowed sinc per 1/16 phase, unit sum, as signed 2.14 when quantized."""
    table = np.zeros((FINE_STEPS, FD_TAPS))
    for phase in range(FINE_STEPS):
        x = np.arange(FD_TAPS) - 3 - phase / FINE_STEPS
        window = 0.42 + 0.5 * np.cos(np.pi * x / 4) + 0.08 * np.cos(np.pi * x / 2)
        table[phase] = np.sinc(x) * window
        table[phase] /= table[phase].sum()
    if quantized:
        table = np.round(table * 2 ** FD_FRAC) / 2 ** FD_FRAC
    return table


FD_TABLE = fd_table()


def fine_grid(snapshots):
    """Sum over channels of |y(f)|^2 at f/16, f = -16 to 16, from c(p - 4) to c(p + 4) per row."""
    padded = np.zeros((snapshots.shape[0], 2 * SNAPSHOT + 3), dtype=complex)
    padded[:, :2 * SNAPSHOT + 1] = snapshots
    power = np.zeros(2 * FINE_STEPS + 1)
    for f in range(-FINE_STEPS, FINE_STEPS + 1):
        k, phase = f // FINE_STEPS, f % FINE_STEPS
        y = padded[:, k + 1:k + 1 + FD_TAPS] @ FD_TABLE[phase]
        power[f + FINE_STEPS] = np.sum(np.abs(y) ** 2)
    return power


def round_half_away(value):
    return int(np.sign(value) * np.floor(abs(value) + 0.5))


def fine_offset(power):
    """First largest grid point and the parabola through it, in 1/256 sample."""
    best = int(np.argmax(power))
    offset = FINE_STEPS * (best - FINE_STEPS)
    if 0 < best < 2 * FINE_STEPS:
        left, mid, right = power[best - 1:best + 2]
        denominator = 2 * mid - left - right
        if denominator > 0:
            offset += round_half_away(8 * (right - left) / denominator)
    return offset


# REFINEMENT
class NoPeak(Exception):
    """The pass answers RefineNoPeak and the job keeps its coarse times."""


@dataclass
class Refinement:
    profile_pre: np.ndarray    # lags -w_r to w_r
    profile_post: np.ndarray
    align: int                 # postamble lag minus preamble lag of the chosen path
    lag_pre: int
    lag_post: int
    fine_pre: int              # 1/256 sample from the lag
    fine_post: int
    grid_pre: np.ndarray       # summed fine grid, f = -16 to 16
    grid_post: np.ndarray
    corr_pre: np.ndarray       # complex correlation, one row per active channel
    corr_post: np.ndarray

    @property
    def t_pre(self):
        return self.lag_pre + self.fine_pre / 256

    @property
    def t_post(self):
        return self.lag_post + self.fine_post / 256


def lag_correlation(spans, ref, w_r):
    """c[h, w_r + l] = sum_j spans[h, w_r + l + j] conj(ref[j]) for l = -w_r to w_r."""
    kernel = np.conj(ref[::-1])[None, :]
    full = signal.fftconvolve(spans, kernel, mode="valid", axes=1)
    assert full.shape[1] == 2 * w_r + 1
    return full


def best_near(profile, centre, reach, low, high):
    """Largest profile entry within reach of centre and inside [low, high], first on a tie."""
    lags = [lag for lag in range(centre - reach, centre + reach + 1) if low <= lag <= high]
    return lags[int(np.argmax([profile[lag] for lag in lags]))]


def interval_bound(mode):
    """Lags by which the refined interval may differ from the coarse one, OSR Lg plus the coarse
    peak error, as in the lower bound of W_r."""
    return mode.osr * mode.lg + modes.REFINE_COARSE_ERROR


def aligned_shape(profile, floor):
    """Amplitude relative to the profile's largest entry, less floor, at least zero."""
    peak = profile.max()
    if peak <= 0:
        return np.zeros_like(profile)
    return np.maximum(np.sqrt(profile / peak) - floor, 0.0)


def refine_profile(spans_pre, spans_post, ref_pre, ref_post, w_r, chan_mask, reach=2,
                   compress="amplitude", bound=None, floor=ALIGN_FLOOR):
    """Same-path peaks and fine offsets of both spans.

    spans_pre and spans_post hold one row per channel of length L + 2 w_r, sample w_r being the
    coarse reference start. Lags and profiles are indexed from -w_r, so entry i is lag i - w_r.
    With a bound, peaks whose distance differs from the coarse interval by more than bound lags
    give NoPeak. floor applies to the amplitude alignment only, and floor=0 with
    compress="amplitude" is the rule without a floor.
    """
    channels = [h for h in range(spans_pre.shape[0]) if (chan_mask >> h) & 1]
    if w_r < SNAPSHOT or not channels:
        raise NoPeak(f"window {w_r}, channels {chan_mask:02x}")
    c_pre = lag_correlation(np.asarray(spans_pre)[channels], ref_pre, w_r)
    c_post = lag_correlation(np.asarray(spans_post)[channels], ref_post, w_r)
    profile_pre = np.sum(np.abs(c_pre) ** 2, axis=0)
    profile_post = np.sum(np.abs(c_post) ** 2, axis=0)
    size = 2 * w_r + 1

    # Square roots keep one strong path from outweighing the others, and the floor keeps the
    # data plateaus beside each reference out of the scores.
    shape_pre, shape_post = profile_pre, profile_post
    if compress == "amplitude":
        shape_pre = aligned_shape(profile_pre, floor)
        shape_post = aligned_shape(profile_post, floor)
    scores = np.zeros(size)
    for index, shift in enumerate(range(-w_r, w_r + 1)):
        first, last = max(0, -shift), min(size, size - shift)
        scores[index] = np.dot(shape_pre[first:last], shape_post[first + shift:last + shift])
    align = int(np.argmax(scores)) - w_r

    # path strongest over both ends, then each end's own peak next to it
    low, high = SNAPSHOT, size - 1 - SNAPSHOT
    lags = np.arange(max(low, low - align), min(high, high - align) + 1)
    if len(lags) == 0:
        raise NoPeak(f"alignment {align} leaves no lag")
    both = profile_pre[lags] + profile_post[lags + align]
    chosen = int(lags[int(np.argmax(both))])
    peak_pre = best_near(profile_pre, chosen, reach, low, high)
    peak_post = best_near(profile_post, chosen + align, reach, low, high)

    grid_pre = fine_grid(c_pre[:, peak_pre - SNAPSHOT:peak_pre + SNAPSHOT + 1])
    grid_post = fine_grid(c_post[:, peak_post - SNAPSHOT:peak_post + SNAPSHOT + 1])
    fine_pre, fine_post = fine_offset(grid_pre), fine_offset(grid_post)
    shift = 256 * (peak_post - peak_pre) + fine_post - fine_pre
    if bound is not None and abs(shift) > 256 * bound:
        raise NoPeak(f"interval moved by {shift / 256:.2f} lags, bound {bound}")
    return Refinement(profile_pre, profile_post, align, peak_pre - w_r, peak_post - w_r,
                      fine_pre, fine_post, grid_pre, grid_post, c_pre, c_post)


# SPANS FROM THE RING
def read_span(mode, bb, start, scale, length):
    """Resampler output at rate fb from input position start in steps of 1 + a, carrier removed.

    Rows are channels. The carrier Doppler is taken out ahead of the filter, as in the block pass.
    """
    positions = start + np.arange(length) * (1 + scale)
    first = max(int(np.floor(positions[0])) - mode.rs_taps, 0)
    last = min(int(np.ceil(positions[-1])) + mode.rs_taps, bb.shape[0])
    origin = int(np.floor(start))
    step = receiver.carrier_doppler_in(mode, scale)
    ramp = np.exp(-2j * np.pi * step * (np.arange(first, last) - origin))
    return receiver.resample(mode, bb[first:last] * ramp[:, None], positions - first).T


@dataclass
class RefinedJob:
    scale: float
    t_pre: float               # ring position of the preamble start, sweep bias removed
    t_post: float
    rs_start: float            # input position of the first block output
    result: Refinement
    raw_pre: float             # before the residual sweep bias is taken out
    raw_post: float


def refine_job(mode, bb, t_pre, t_post, scale, w_r, chan_mask=0xFF, **options):
    """Second pass from the corrected coarse times and scale, as eu_job_seq would apply it."""
    step = 1 + scale
    spans_pre = read_span(mode, bb, t_pre - w_r * step, scale, mode.pre_len + 2 * w_r)
    spans_post = read_span(mode, bb, t_post - w_r * step, scale, mode.post_len + 2 * w_r)
    options.setdefault("bound", interval_bound(mode))
    found = refine_profile(spans_pre, spans_post, mode.tables["pre"], mode.tables["post"], w_r,
                           chan_mask, **options)
    new_pre = t_pre + found.t_pre * step
    new_post = t_post + found.t_post * step
    refined = (new_post - new_pre) / mode.l_nom - 1
    raw_pre, raw_post = new_pre, new_post

    # The residual scale still moves both sweeps by sweep_delay times it. It cancels in M but
    # not in the block start, so the preamble time is corrected for it as for the coarse pass.
    new_pre = receiver.job_time(new_pre - mode.sweep_delay * (refined - scale))
    new_post = receiver.job_time(new_post - mode.sweep_delay * (refined - scale))
    rs_start = receiver.block_start(mode, new_pre, refined)
    return RefinedJob(refined, new_pre, new_post, rs_start, found, raw_pre, raw_post)


# THE SEQUENCER'S USE OF THE PASS
@dataclass
class JobTimes:
    status: str                # "ok" refined, "no_peak" coarse with one pulse, "none" no pass
    coarse_scale: float
    scale: float
    t_pre: float               # job record times, sweep bias removed
    t_post: float
    job: RefinedJob = None
    overrun: bool = False      # the job ends OVERRUN with no block


def pass_window(mode):
    return min(mode.refine_win, modes.REFINE_WIN_MAX)


def span_room(mode, t_pre_job, scale=0.0):
    """First frame that the preamble span reads, from the job record's t_pre and scale. The
    sequencer skips the pass when this is negative. A scale left out counts as ratio 1."""
    return receiver.first_read(mode, t_pre_job - pass_window(mode) * (1 + scale))


def window_scales(mode):
    """Largest excess E_hi and shortfall E_lo of a coarse interval over L_nom, in samples, that
    the detector's postamble window can produce."""
    spread = mode.l_nom * 10486 // 2 ** 20 + 1
    return spread + mode.post_margin + mode.det_hold + 8, spread + mode.post_margin + 4


def claim_start(mode, t_pre_raw):
    """Ring claim of an open packet in frames, from the detector's preamble time, with every
    term at the worst scale of the postamble window. The protection pointer can still raise it."""
    scale_high, scale_low = window_scales(mode)
    half_taps = (mode.rs_taps + 1) // 2
    sweep_raw = int(round(mode.sweep_delay * 256))
    lags = pass_window(mode) + SNAPSHOT if mode.refine_enable else 0
    scale_sweep = scale_low if sweep_raw < 0 else scale_high
    reach = -(-(256 * lags * scale_high + abs(sweep_raw) * scale_sweep) // (256 * mode.l_nom))
    back = half_taps + 4 + reach
    if not mode.refine_enable:
        return max(int(np.floor(t_pre_raw)) - back, 0)
    return max(8 * ((int(np.floor(t_pre_raw)) - back - half_taps - lags) // 8), 0)


def postamble_span_end(mode, t_post_job, scale):
    """One past the last frame that the postamble span reads, from the job record's t_post and
    the coarse scale. The span's last output lies L_post + W - 1 outputs after t_post, and the
    filter reads floor(T / 2) frames past it."""
    outputs = mode.post_len + pass_window(mode) - 1
    return int(np.floor(t_post_job + outputs * (1 + scale))) + mode.rs_taps // 2 + 1


def sequencer_pass(mode, bb, t_pre_raw, t_post_raw, chan_mask, start_rule=True):
    """Coarse estimate from the detector's peaks, then the pass and the recomputed job record.

    A pass without a usable peak, or a refined interval outside 1/2 to 2 of L_nom, keeps the
    coarse values. A window above RefineWinMax is used as RefineWinMax. With start_rule, the
    rules for the start of capture apply as well. A preamble span that would read below frame 0
    skips the pass, a refined block start that would read there keeps the coarse values, and a
    job whose first block would read there ends OVERRUN. A skipped pass leaves no pulse when the
    job ends OVERRUN at the close. start_rule off leaves all three out, for diagnosis only."""
    coarse = receiver.doppler_scale(mode, t_pre_raw, t_post_raw)
    t_pre = receiver.corrected_time(mode, t_pre_raw, coarse)
    t_post = receiver.corrected_time(mode, t_post_raw, coarse)
    overrun = start_rule and receiver.first_read(mode, receiver.block_start(mode, t_pre, coarse)) < 0
    kept = JobTimes("no_peak", coarse, coarse, t_pre, t_post, overrun=overrun)
    if start_rule and span_room(mode, t_pre, coarse) < 0:
        return JobTimes("none", coarse, coarse, t_pre, t_post, overrun=True) if overrun else kept
    try:
        job = refine_job(mode, bb, t_pre, t_post, coarse, pass_window(mode), chan_mask)
    except NoPeak:
        return kept
    if not 0.5 <= 1 + job.scale < 2:
        return kept
    if start_rule and receiver.first_read(mode, job.rs_start) < 0:
        return kept
    return JobTimes("ok", coarse, job.scale, job.t_pre, job.t_post, job)
