"""Span cases for the eu_dop_refine unit tests, and their comparison against the model."""
import pathlib
import sys
from dataclasses import dataclass
from fractions import Fraction

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import refine  # noqa: E402

ONE = 1 << 32
REF_DEPTH = 4096
LANE_CYCLES = 18   # lane cycles per snapshot point
SNAP_SLACK = 32    # span request to first point and the lanes' pipeline


@dataclass
class Case:
    seed: int
    len_pre: int
    len_post: int
    win: int
    chan_mask: int = 0xFF
    pre_bank: int = 0
    post_bank: int = 1
    ratio: int = ONE + 42950        # 1 + 1e-5 in 4.32
    cd_step: int = 0x0123_4567
    t_pre: int = (81234 << 8) + 77  # coarse times, 1/256 sample
    t_post: int = (181234 << 8) + 201
    delay: float = 1.37             # path delay from the coarse time, fb samples
    drift: float = -0.81            # postamble delay minus preamble delay
    paths: int = 2
    path_gap: float = 2.6           # second path after the first, fb samples
    post_gains: tuple = (1.0, 1.0)  # path amplitudes at the postamble against the preamble
    hfm: bool = True
    snr_db: float = -6.0            # per hydrophone and sample
    ready_pct: int = 60             # reference port ready probability
    gap_pct: int = 20               # point gaps from the resampler
    abort_at: int = 0               # cycle of a job abort, 0 is none
    error_span: int = -1            # span answered with an AXI error, 100 and 101 a scratch range
    budget: int = 0                 # cycle limit of the pass, 0 is none
    point_period: int = 0           # least cycles between points, 2 taps for the real resampler
    scratch_base: int = 0x20_0004_0000
    osr_log2: int = 1               # with lg, the bound on the interval's move
    lg: int = 64

    @property
    def bound(self):
        return (self.lg << self.osr_log2) + refine.modes.REFINE_COARSE_ERROR


def reference(case, length, rng, post):
    if case.hfm:
        fc = 140e3 if not post else 139e3
        wave = refine.hfm_reference(length, fc, 8e3, 3.6e3)
    else:
        wave = np.exp(2j * np.pi * rng.random(length))
    return np.round(wave * 120.0)


def shifted(wave, size, position):
    """wave placed at a fractional position in a row of size samples, band-limited."""
    padded = np.zeros(2 * size, dtype=complex)
    padded[:len(wave)] = wave
    freq = np.fft.fftfreq(2 * size)
    return np.fft.ifft(np.fft.fft(padded) * np.exp(-2j * np.pi * freq * position))[:size]


def make_spans(case, ref, delay, rng, gains):
    size = len(ref) + 2 * case.win
    spans = np.zeros((8, size), dtype=complex)
    for path, (offset, gain) in enumerate(zip((0.0, case.path_gap), gains.T)):
        if path >= case.paths:
            break
        row = shifted(ref, size, case.win + delay + offset)
        spans += gain[:, None] * row[None, :]
    noise_amp = np.sqrt(np.mean(np.abs(spans) ** 2) / 10 ** (case.snr_db / 10) / 2)
    spans += noise_amp * (rng.standard_normal(spans.shape) + 1j * rng.standard_normal(spans.shape))
    scale = 12000.0 / np.max(np.abs(np.concatenate([spans.real, spans.imag])))
    spans = np.round(spans * scale)
    return np.clip(spans.real, -32768, 32767) + 1j * np.clip(spans.imag, -32768, 32767)


def build(case):
    rng = np.random.default_rng(case.seed)
    ref_pre = reference(case, case.len_pre, rng, post=False)
    ref_post = reference(case, case.len_post, rng, post=True)
    gains = (rng.standard_normal((8, 2)) + 1j * rng.standard_normal((8, 2))) * [1.0, 0.6]
    fading = (rng.standard_normal((8, 2)) + 1j * rng.standard_normal((8, 2))) * 0.3
    spans_pre = make_spans(case, ref_pre, case.delay, rng, gains)
    spans_post = make_spans(case, ref_post, case.delay + case.drift, rng,
                            (gains + fading) * np.array(case.post_gains)[None, :])
    return ref_pre, ref_post, spans_pre, spans_post


# Largest profile error of the correlation by transforms, as a fraction of the profile's
# largest entry. In eu_fft's 18-bit block floating point each of the seven passes of the
# forward and of the inverse transform rounds a part to 2^-18 of its block's largest part, the
# stored reference spectrum is rounded to 2^-16 and the spectrum product to 2^-18. Added as
# worst cases over both parts that is 1.0e-4 of the largest correlation amplitude. The largest
# spectrum bin is at most four times the average for the references used here, which gives
# 4.1e-4, and a power moves by twice its amplitude's relative error, 8.2e-4. We round up to
# 2^-10. It bounds the profile words, and a lag choice other than the model's passes only when
# the model's own candidates are closer than errors of this size can move them.
TRANSFORM_BOUND = 2.0 ** -10

SCRATCH_INFO = 512


def round256(value):
    return (value + 255) // 256 * 256


def scratch_layout(len_pre, len_post, win):
    """Span stride and bytes of the pass's scratch area, from the layout in the interface."""
    stride = round256(4 * (max(len_pre, len_post) + 2 * win))
    points = max(len_pre, len_post) + 2 * win
    nf = 1 << (points - 1).bit_length()
    return stride, SCRATCH_INFO + 8 * stride + 4 * nf


def word16(value):
    return ((int(value.imag) & 0xFF) << 8) | (int(value.real) & 0xFF)


def point_hex(column):
    text = ""
    for ch in reversed(range(8)):
        text += f"{int(column[ch].real) & 0xFFFF:04x}{int(column[ch].imag) & 0xFFFF:04x}"
    return text


def expected_time(coarse, lag, fine, ratio):
    exact = Fraction(coarse, 256) + (lag + Fraction(fine, 256)) * Fraction(ratio, ONE)
    return exact


def write_case(builddir, case, built=None):
    """Case files and the model's result; built gives the references and spans of a case made
    elsewhere, as build() returns them."""
    out = pathlib.Path(builddir)
    ref_pre, ref_post, spans_pre, spans_post = build(case) if built is None else built
    no_peak = 1 if case.win < 4 or case.chan_mask == 0 else 0
    result = None
    if not no_peak:
        try:
            result = refine.refine_profile(spans_pre, spans_post, ref_pre, ref_post, case.win,
                                           case.chan_mask, bound=case.bound)
        except refine.NoPeak as refused:
            print(f"model: {refused}")
            no_peak = 2

    tables = np.zeros((4, REF_DEPTH), dtype=int)
    rng = np.random.default_rng(case.seed + 1000)
    for which in range(4):
        tables[which] = rng.integers(0, 1 << 16, REF_DEPTH)
    tables[case.pre_bank, :case.len_pre] = [word16(v) for v in ref_pre]
    tables[2 + case.post_bank, :case.len_post] = [word16(v) for v in ref_post]
    with open(out / "ref.hex", "w") as f:
        for value in tables.reshape(-1):
            f.write(f"{value:04x}\n")
    for name, spans in (("span_pre.hex", spans_pre), ("span_post.hex", spans_post)):
        with open(out / name, "w") as f:
            for n in range(spans.shape[1]):
                f.write(point_hex(spans[:, n]) + "\n")

    with open(out / "cfg.txt", "w") as f:
        f.write(f"{case.len_pre} {case.len_post} {case.win} {case.chan_mask:x} "
                f"{case.pre_bank} {case.post_bank}\n")
        f.write(f"{case.t_pre:x} {case.t_post:x} {case.ratio:x} {case.cd_step & 0xFFFFFFFF:x}\n")
        f.write(f"{case.ready_pct} {case.gap_pct} {case.abort_at} {case.error_span} {case.budget} "
                f"{case.point_period}\n")
        stride, size = scratch_layout(case.len_pre, case.len_post, case.win)
        f.write(f"{case.scratch_base:x} {size} {stride}\n")
        f.write(f"{case.osr_log2} {case.lg}\n")

    if no_peak:
        empty = np.zeros(0)
        np.savez(out / "case.npz", profile_pre=empty, profile_post=empty, grid_pre=empty,
                 grid_post=empty, numbers=np.array([0, 0, 0, 0, 0, case.win, case.t_pre,
                                                    case.t_post, case.ratio, case.abort_at,
                                                    case.error_span, no_peak], dtype=np.int64))
        return None
    np.savez(out / "case.npz", profile_pre=result.profile_pre, profile_post=result.profile_post,
             grid_pre=result.grid_pre, grid_post=result.grid_post, corr_pre=result.corr_pre,
             corr_post=result.corr_post,
             lanes=np.array([case.len_pre, case.len_post, case.point_period], dtype=np.int64),
             numbers=np.array([result.align, result.lag_pre, result.lag_post,
                               result.fine_pre, result.fine_post, case.win, case.t_pre,
                               case.t_post, case.ratio, case.abort_at, case.error_span, 0],
                              dtype=np.int64))
    return result


def read_results(builddir):
    values = {}
    for line in (pathlib.Path(builddir) / "result.txt").read_text().splitlines():
        key, value = line.split()
        values[key] = int(value, 0)
    profile = {0: {}, 1: {}}
    for line in (pathlib.Path(builddir) / "profile.txt").read_text().splitlines():
        post, index, exp, man = (int(v) for v in line.split())
        profile[post][index] = man * 2.0 ** (exp - 23) if man else 0.0
    grids = {0: [], 1: []}
    for line in (pathlib.Path(builddir) / "grid.txt").read_text().splitlines():
        post, power = (int(v) for v in line.split())
        grids[post].append(power)
    return values, profile, grids


def alignment_scores(shape_pre, shape_post):
    """S(d), d = -W to W, of two amplitude shapes."""
    size = len(shape_pre)
    w_r = (size - 1) // 2
    scores = np.zeros(size)
    for index, shift in enumerate(range(-w_r, w_r + 1)):
        first, last = max(0, -shift), min(size, size - shift)
        scores[index] = np.dot(shape_pre[first:last], shape_post[first + shift:last + shift])
    return scores


# Truncation of the design's square roots and floor, against an amplitude of 1 at the peak.
ROOT_STEP = 2.0 ** -20


def shape_limits(profile, error):
    """Least and largest floored amplitudes that a profile off by at most error of its largest
    entry can give. Scaled to the largest entry, every entry then moves by at most
    2 error / (1 - error), and the root and the floor keep the order."""
    peak = np.max(profile)
    if peak <= 0:
        return np.zeros_like(profile), np.zeros_like(profile)
    scaled = profile / peak
    spread = 2 * error / (1 - error)
    low = np.sqrt(np.maximum(scaled - spread, 0.0)) - refine.ALIGN_FLOOR - ROOT_STEP
    high = np.sqrt(scaled + spread) - refine.ALIGN_FLOOR + ROOT_STEP
    return np.maximum(low, 0.0), np.maximum(high, 0.0)


def accept_choice(name, got, want, values, margin, used):
    """A choice other than the model's passes only when the model's own value there is within
    margin of its best; returns a failure text or None."""
    if got == want:
        return None
    if values(want) - values(got) <= margin:
        print(f"{name}: design {got}, model {want}, within the tie tolerance "
              f"({values(want) - values(got):.3e} of {margin:.3e})")
        used.append(name)
        return None
    return f"{name}: design {got}, model {want}, {values(want) - values(got):.3e} apart, " \
           f"tolerance {margin:.3e}"


def compare(builddir, profile_bound=2.0 ** -22, normalized=False, fine_bound=1, tie_bound=0.0):
    """Lags, profiles and fine timing of the design against the model; returns failures.

    With normalized set, profile errors are taken against each profile's largest entry. A
    nonzero tie_bound is the largest profile error, as a fraction of the profile's largest
    entry, that the design's correlation may make; a lag choice other than the model's then
    passes when the model's own candidates differ by less than that error can move them. The
    fine offsets are held to the model's at the design's lags.
    """
    data = np.load(pathlib.Path(builddir) / "case.npz")
    align, lag_pre, lag_post, fine_pre, fine_post, win, t_pre, t_post, ratio, abort_at, \
        error_span, no_peak = (int(v) for v in data["numbers"])
    values, profile, grids = read_results(builddir)
    failures = []

    # No usable window or no hydrophone, or peaks too far apart: the coarse times come back
    # with RefineNoPeak. A refused interval is known only after both spans and both snapshots.
    if no_peak:
        want = (1, t_pre, t_post, 0 if no_peak == 1 else 4)
        got = (values["status"], values["t_pre"], values["t_post"], values["spans"])
        print(f"status, times, span requests: design {got}, expected {want}")
        if got != want:
            failures.append("a pass without usable peaks did not return the coarse times")
        return failures

    if abort_at or error_span >= 0:
        want = 2 if abort_at else 3
        print(f"stopped pass: status {values['first_status']}, expected {want}")
        if values["first_status"] != want:
            failures.append(f"stopped pass ended with status {values['first_status']}, "
                            f"expected {want}")

    if values["status"] != 0:
        return [f"status {values['status']}, expected 0"]

    # The lanes take two cycles for each of the nine lags of a point, so a chunk of L + 8 points
    # takes at least 18 (L + 8) cycles, and about that while the points come faster. Cases
    # with the real resampler carry no lane figures.
    if "lanes" in data:
        len_pre, len_post, period = (int(v) for v in data["lanes"])
        for name, length in (("pre", len_pre), ("post", len_post)):
            got = values[f"snap_cycles_{name}"]
            least = LANE_CYCLES * (length + 8)
            most = least + SNAP_SLACK if period < LANE_CYCLES else None
            print(f"snapshot {name}: {got} cycles for {length + 8} points, least {least}")
            if got < least or (most is not None and got > most):
                limits = f"{least} to {most}" if most is not None else f"at least {least}"
                failures.append(f"snapshot {name}: {got} cycles, expected {limits}")

    for post, name in ((0, "profile_pre"), (1, "profile_post")):
        model = data[name]
        got = profile[post]
        if sorted(got) != list(range(len(model))):
            failures.append(f"{name}: {len(got)} entries written, expected {len(model)}")
            continue
        rtl = np.array([got[i] for i in range(len(model))])
        scale = np.max(model) if normalized else np.maximum(model, np.max(model) * 1e-12)
        error = np.max(np.abs(rtl - model) / scale)
        print(f"{name}: {len(model)} lags, worst relative error {error:.2e}")
        if error > profile_bound:
            failures.append(f"{name}: relative error {error:.2e} above {profile_bound:.2e}")

    # Lag choices, each against the model's values at the design's earlier choices.
    pre, post = data["profile_pre"], data["profile_post"]
    size = len(pre)
    used = []
    got_align = values["align"]
    got_pre, got_post = values["peak_pre"] - win, values["peak_post"] - win
    print(f"align, lags: design {(got_align, got_pre, got_post)}, "
          f"model {(align, lag_pre, lag_post)}")
    margin_pre, margin_post = tie_bound * np.max(pre), tie_bound * np.max(post)

    # The design's shift may differ from the model's only where its score, at the most that the
    # profile errors allow, reaches the least score of the model's shift.
    scores = alignment_scores(refine.aligned_shape(pre, refine.ALIGN_FLOOR),
                              refine.aligned_shape(post, refine.ALIGN_FLOOR))
    low_pre, high_pre = shape_limits(pre, tie_bound)
    low_post, high_post = shape_limits(post, tie_bound)
    if not -win <= got_align <= win:
        failures.append(f"alignment: design {got_align}, outside -{win} to {win}")
        return failures
    least = alignment_scores(low_pre, low_post)[align + win]
    most = alignment_scores(high_pre, high_post)[got_align + win]
    score_margin = (most - scores[got_align + win]) + (scores[align + win] - least)
    failure = accept_choice("alignment", got_align, align, lambda d: scores[d + win],
                            score_margin, used)
    if failure:
        failures.append(failure)
    low, high = 4, size - 5
    lags = np.arange(max(low, low - got_align), min(high, high - got_align) + 1)
    both = pre[lags] + post[lags + got_align]

    def near(centre):
        return [i for i in range(centre - 2, centre + 3) if low <= i <= high]

    # The path choice is not observed, so each end's lag is held to the best of the model's
    # candidates that the margins leave open.
    for name, got, want, end, margin, offset in (
            ("lag_pre", got_pre, lag_pre, pre, margin_pre, 0),
            ("lag_post", got_post, lag_post, post, margin_post, got_align)):
        if got_align == align and got == want:
            continue
        if tie_bound == 0:
            failures.append(f"{name}: design {got}, model {want}")
            continue
        choices = lags[both >= np.max(both) - 2 * (margin_pre + margin_post)]
        reachable = set()
        for chosen in choices:
            candidates = near(int(chosen) + offset)
            best = max(end[i] for i in candidates)
            reachable.update(i for i in candidates if end[i] >= best - 2 * margin)
        if got + win in reachable:
            print(f"{name}: design {got}, model {want}, within the tie tolerance")
            used.append(name)
        else:
            failures.append(f"{name}: design {got}, model {want}, outside the tie tolerance")
    if used:
        print(f"tie tolerance used for: {', '.join(used)}")
    else:
        print("tie tolerance not used")

    # Fine timing of the model at the design's lags.
    model_fine = {}
    for post_end, name, corr, index in ((0, "grid_pre", data["corr_pre"], got_pre + win),
                                        (1, "grid_post", data["corr_post"], got_post + win)):
        if index < 4 or index > size - 5:
            failures.append(f"{name}: lag index {index} outside the snapshot range")
            continue
        grid = refine.fine_grid(corr[:, index - 4:index + 5])
        model_fine[post_end] = refine.fine_offset(grid)
        model = grid / np.max(grid)
        rtl = np.array(grids[post_end], dtype=float)
        if len(rtl) != len(model):
            failures.append(f"{name}: {len(rtl)} grid points, expected {len(model)}")
            continue
        error = np.max(np.abs(rtl / np.max(rtl) - model))
        print(f"{name}: worst normalized difference {error:.2e}")
        if error > 1e-3:
            failures.append(f"{name}: normalized difference {error:.2e} above 1e-3")

    for post_end, key in ((0, "fine_pre"), (1, "fine_post")):
        if post_end not in model_fine:
            continue
        want = model_fine[post_end]
        print(f"{key}: design {values[key]}, model {want} at the design's lag (1/256 sample)")
        if abs(values[key] - want) > fine_bound:
            failures.append(f"{key}: {values[key]} against {want}, more than {fine_bound}/256 "
                            f"apart")

    for key, coarse, lag, fine in (("t_pre", t_pre, got_pre, values["fine_pre"]),
                                   ("t_post", t_post, got_post, values["fine_post"])):
        exact = expected_time(coarse, lag, fine, ratio)
        diff = Fraction(values[key], 256) - exact
        print(f"{key}: design {values[key] / 256:.6f}, exact {float(exact):.6f}, "
              f"difference {float(diff) * 256:.3f}/256")
        if abs(diff) > Fraction(1, 512):
            failures.append(f"{key}: rounding error {float(diff) * 256:.3f}/256")
    return failures


def check(builddir, **bounds):
    """compare() with its failures printed; the exit status."""
    failures = compare(builddir, **bounds)
    for failure in failures:
        print("FAIL:", failure)
    print("CHECK PASSED" if not failures else "CHECK FAILED")
    return 1 if failures else 0
