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
    error_span: int = -1            # span request answered with an AXI error
    budget: int = 0                 # cycle limit of the pass, 0 is none
    point_period: int = 0           # least cycles between points, 2 taps for the real resampler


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


def write_case(builddir, case):
    out = pathlib.Path(builddir)
    ref_pre, ref_post, spans_pre, spans_post = build(case)
    no_peak = case.win < 4 or case.chan_mask == 0
    result = None
    if not no_peak:
        result = refine.refine_profile(spans_pre, spans_post, ref_pre, ref_post, case.win,
                                       case.chan_mask)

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

    if no_peak:
        empty = np.zeros(0)
        np.savez(out / "case.npz", profile_pre=empty, profile_post=empty, grid_pre=empty,
                 grid_post=empty, numbers=np.array([0, 0, 0, 0, 0, case.win, case.t_pre,
                                                    case.t_post, case.ratio, case.abort_at,
                                                    case.error_span, 1], dtype=np.int64))
        return None
    np.savez(out / "case.npz", profile_pre=result.profile_pre, profile_post=result.profile_post,
             grid_pre=result.grid_pre, grid_post=result.grid_post,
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


def compare(builddir, profile_bound=2.0 ** -22, normalized=False, fine_bound=1):
    """Lags, profiles and fine timing of the design against the model; returns failures.

    With normalized set, profile errors are taken against each profile's largest entry, for
    spans that the design resamples itself and so differ from the model's by rounding.
    """
    data = np.load(pathlib.Path(builddir) / "case.npz")
    align, lag_pre, lag_post, fine_pre, fine_post, win, t_pre, t_post, ratio, abort_at, \
        error_span, no_peak = (int(v) for v in data["numbers"])
    values, profile, grids = read_results(builddir)
    failures = []

    # No usable window or no hydrophone: the coarse times come back with RefineNoPeak.
    if no_peak:
        got = (values["status"], values["t_pre"], values["t_post"], values["spans"])
        print(f"status, times, span requests: design {got}, expected {(1, t_pre, t_post, 0)}")
        if got != (1, t_pre, t_post, 0):
            failures.append("a pass without a usable window did not return the coarse times")
        return failures

    if abort_at or error_span >= 0:
        want = 2 if abort_at else 3
        print(f"stopped pass: status {values['first_status']}, expected {want}")
        if values["first_status"] != want:
            failures.append(f"stopped pass ended with status {values['first_status']}, "
                            f"expected {want}")

    if values["status"] != 0:
        return [f"status {values['status']}, expected 0"]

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

    got = (values["align"], values["peak_pre"] - win, values["peak_post"] - win)
    print(f"align, lags: design {got}, model {(align, lag_pre, lag_post)}")
    if got != (align, lag_pre, lag_post):
        failures.append("alignment or chosen lags differ from the model")

    for post, name in ((0, "grid_pre"), (1, "grid_post")):
        model = data[name] / np.max(data[name])
        rtl = np.array(grids[post], dtype=float)
        if len(rtl) != len(model):
            failures.append(f"{name}: {len(rtl)} grid points, expected {len(model)}")
            continue
        error = np.max(np.abs(rtl / np.max(rtl) - model))
        print(f"{name}: worst normalized difference {error:.2e}")
        if error > 1e-3:
            failures.append(f"{name}: normalized difference {error:.2e} above 1e-3")

    for key, want in (("fine_pre", fine_pre), ("fine_post", fine_post)):
        print(f"{key}: design {values[key]}, model {want} (1/256 sample)")
        if abs(values[key] - want) > fine_bound:
            failures.append(f"{key}: {values[key]} against {want}, more than {fine_bound}/256 "
                            f"apart")

    for key, coarse, lag, fine in (("t_pre", t_pre, lag_pre, values["fine_pre"]),
                                   ("t_post", t_post, lag_post, values["fine_post"])):
        exact = expected_time(coarse, lag, fine, ratio)
        diff = Fraction(values[key], 256) - exact
        print(f"{key}: design {values[key] / 256:.6f}, exact {float(exact):.6f}, "
              f"difference {float(diff) * 256:.3f}/256")
        if abs(diff) > Fraction(1, 512):
            failures.append(f"{key}: rounding error {float(diff) * 256:.3f}/256")
    return failures
