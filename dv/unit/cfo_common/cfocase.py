"""Stimulus and NumPy reference model of the CFO stage tests."""
import pathlib
import sys

import numpy as np

NUM_CH = 8
MAP_NULL, MAP_PILOT, MAP_DATA = 0, 1, 2
FIB = [0, 1, 1, 2, 3, 5, 8, 13, 21, 34, 55, 89, 144, 233, 377, 610]   # FIB[j] = F(j)
AMBIGUOUS = 2e-4               # relative energy difference that fixed point may reverse
Y_RMS_DB = -60.0               # Y error against the model, relative to the rms of Y
Y_PEAK = 2.0 ** -10            # largest Y error, relative to the largest component
NOISE_REL = 0.01               # noise value against the model


def scratch_offsets(n_log2, lg, pilots):
    """Byte offsets of the scratch arrays, as the scratch layout defines them."""
    def align(x):
        return (x + 255) & ~255
    n = 1 << n_log2
    rs = align((n + lg) * 4)
    y = align(n * 4)
    pil = align(pilots * 4)
    info = 512
    return {
        "rs": lambda slot, ch: info + rs * (slot * NUM_CH + ch),
        "y": lambda slot, ch: info + rs * 2 * NUM_CH + y * (slot * NUM_CH + ch),
        "pilot": lambda slot, ch: info + (rs + y) * 2 * NUM_CH + pil * (slot * NUM_CH + ch),
        "info": lambda slot: slot * 256,
    }


def comb_bins(n, k0, dp, pilots):
    """FFT bins of the pilots, which sit at signed subcarriers k0 + p dp."""
    f = k0 + dp * np.arange(pilots)
    assert -n // 2 <= f[0] and f[-1] <= n // 2 - 1, "comb outside the band"
    return f % n


def make_map(n, k0, dp, pilots, edge, symbols):
    """DC and the band edges near +-N/2 are nulls, and the comb is placed over them."""
    kind = np.full(n, MAP_DATA)
    kind[0] = MAP_NULL
    kind[n // 2 - edge:n // 2 + edge] = MAP_NULL
    sym = np.zeros(n, dtype=int)
    comb = comb_bins(n, k0, dp, pilots)
    kind[comb] = MAP_PILOT
    sym[comb] = symbols
    return kind, sym


def make_case(builddir, seed, p):
    """Write case.txt for the testbench and case.npz for the checker."""
    rng = np.random.default_rng(1000 + int(seed))
    n = 1 << p["n_log2"]
    lg = p["lg"]
    dp = 1 << p["dp_log2"]
    symbols = rng.integers(0, 4, p["pilots"])
    kind, sym = make_map(n, p["k0"], dp, p["pilots"], p["edge"], symbols)

    # transmitted block, unit-power QPSK on data and pilot bins
    qpsk = lambda b: ((2 * (b & 1) - 1) + 1j * (2 * (b >> 1) - 1)) / np.sqrt(2)
    spectrum = np.zeros(n, dtype=complex)
    data = kind == MAP_DATA
    spectrum[data] = qpsk(rng.integers(0, 4, data.sum()))
    spectrum[kind == MAP_PILOT] = qpsk(sym[kind == MAP_PILOT])
    body = np.fft.ifft(spectrum) * np.sqrt(n)
    if p["cp"]:
        block = np.concatenate([body[n - lg:], body])
    else:
        block = np.concatenate([body, np.zeros(lg)])

    cfo = p["cfo"] + rng.uniform(-0.05, 0.05)
    windows = np.zeros((NUM_CH, n + lg), dtype=np.int64)
    lpc = 2
    for ch in range(NUM_CH):
        if not (p["mask"] >> ch) & 1:
            continue
        taps = np.zeros(lg // 2 + 1, dtype=complex)
        taps[0] = 1.0
        for _ in range(2 if lg >= 4 else 0):
            taps[rng.integers(1, lg // 2 + 1)] += 0.5 * np.exp(2j * np.pi * rng.uniform())
        taps *= np.exp(2j * np.pi * rng.uniform())
        rx = np.convolve(np.concatenate([np.zeros(lpc), block]), taps)[:n + lg]
        m = np.arange(n + lg)
        rx = rx * np.exp(2j * np.pi * cfo * m / n)
        noise = (rng.standard_normal(n + lg) + 1j * rng.standard_normal(n + lg)) / np.sqrt(2)
        rx = rx + noise * 10 ** (-p["snr"] / 20) * np.sqrt(np.mean(np.abs(rx) ** 2))
        rx *= p["level"] * 32767 / np.max(np.abs(np.concatenate([rx.real, rx.imag])))
        re = np.clip(np.round(rx.real), -32768, 32767).astype(np.int64)
        im = np.clip(np.round(rx.imag), -32768, 32767).astype(np.int64)
        windows[ch] = (re & 0xffff) | ((im & 0xffff) << 16)

    map_kind = kind.copy()
    if p.get("wrong_map"):
        map_kind[(p["k0"] + dp * 3) % n] = MAP_DATA
    codes = (sym << 2) | map_kind

    blocks = p["blocks"]
    with open(pathlib.Path(builddir) / "case.txt", "w") as f:
        f.write(f"{p['n_log2']} {lg} {int(p['cp'])} {p['k0']} {p['dp_log2']} {p['pilots']} "
                f"{p['start']} {p['step']} {p['count']} {p['refine']} {p['mask']:x} "
                f"{p['base']:x} {len(blocks)}\n")
        for slot, abort in blocks:
            abort_at = abort if abort >= 0 else int(rng.integers(50, -abort))
            f.write(f"{slot} {abort_at}\n")
        f.write("\n".join(f"{c:x}" for c in codes) + "\n")
        for ch in range(NUM_CH):
            f.write("\n".join(f"{w & 0xffffffff:08x}" for w in windows[ch]) + "\n")
    np.savez(pathlib.Path(builddir) / "case.npz", windows=windows, kind=map_kind, sym=sym,
             cfo=cfo, **{k: v for k, v in p.items() if k not in ("blocks", "cfo")})


# REFERENCE MODEL

def to_complex(words):
    re = (words & 0xffff).astype(np.int64)
    im = ((words >> 16) & 0xffff).astype(np.int64)
    re = np.where(re >= 0x8000, re - 0x10000, re)
    im = np.where(im >= 0x8000, im - 0x10000, im)
    return re + 1j * im


def spectrum_at(w, offset, n, lg, cp):
    """Transform of the rotated and folded window, offset in 1/256 subcarrier."""
    m = np.arange(n + lg)
    v = w * np.exp(-2j * np.pi * offset * m / (256.0 * n))
    if cp:
        z = v[lg:lg + n]
    else:
        z = v[:n].copy()
        z[:lg] += v[n:n + lg]
    return np.fft.fft(z)


class NeedChoice(Exception):
    pass


def search_outcomes(energy, start, step, count, refine):
    """Every (grid index, offset) that the search can reach when comparisons closer than
    AMBIGUOUS are allowed to go either way."""

    def less(a, b, choices, used):
        if abs(a - b) > AMBIGUOUS * max(a, b):
            return a < b
        if used[0] >= len(choices):
            raise NeedChoice
        used[0] += 1
        return choices[used[0] - 1]

    def run(choices):
        used = [0]
        best_e, best_f, grid_best = None, None, 0

        def consider(e, f, grid_index=None):
            nonlocal best_e, best_f, grid_best
            if best_e is None or less(f, best_f, choices, used):
                best_e, best_f = e, f
                if grid_index is not None:
                    grid_best = grid_index

        for c in range(count):
            e = start + c * step
            consider(e, energy(e), c)
        evals = 0
        if refine > 0 and step > 0:
            # the grid best is the first point of the bracket, so it is never evaluated again
            j = min(k for k in range(5, len(FIB)) if FIB[k - 2] >= step)
            centre, f1 = best_e, best_f
            low = centre - FIB[j - 2]
            x1, x2 = centre, centre + FIB[j - 3]
            f2 = energy(x2)
            consider(x2, f2)
            evals = 1
            while evals < refine and j >= 6:
                left = f2 is None or (f1 is not None and not less(f2, f1, choices, used))
                if left:
                    x2, f2 = x1, f1
                    x1 = low + FIB[j - 3]
                    new = x1
                else:
                    low, x1, f1 = x1, x2, f2
                    x2 = low + FIB[j - 2]
                    new = x2
                j -= 1
                f = None
                if centre - step <= new <= centre + step:
                    f = energy(new)
                    consider(new, f)
                    evals += 1
                if left:
                    f1 = f
                else:
                    f2 = f
        return grid_best, best_e, evals

    outcomes = {}
    queue = [[]]
    while queue:
        choices = queue.pop()
        try:
            gi, e, evals = run(choices)
            outcomes[(gi, e)] = evals
        except NeedChoice:
            queue.append(choices + [True])
            queue.append(choices + [False])
        if len(outcomes) > 64:
            break
    return outcomes


def fail(msg):
    print("FAIL:", msg)
    return 1


def check(builddir, seed):
    case = np.load(pathlib.Path(builddir) / "case.npz")
    n = 1 << int(case["n_log2"])
    lg = int(case["lg"])
    cp = bool(case["cp"])
    pilots = int(case["pilots"])
    k0 = int(case["k0"])
    dp = 1 << int(case["dp_log2"])
    mask = int(case["mask"])
    kind = case["kind"]
    sym = case["sym"]
    chans = [ch for ch in range(NUM_CH) if (mask >> ch) & 1]
    w = {ch: to_complex(case["windows"][ch]) for ch in chans}
    nulls = kind == MAP_NULL
    comb = comb_bins(n, k0, dp, pilots)
    on_comb = np.zeros(n, dtype=bool)
    on_comb[comb] = True
    expect_flag = int(np.any((kind == MAP_PILOT) != on_comb))

    cache = {}

    def energy(e):
        if e not in cache:
            cache[e] = sum(np.sum(np.abs(spectrum_at(w[ch], e, n, lg, cp)[nulls]) ** 2)
                           for ch in chans)
        return cache[e]

    outcomes = search_outcomes(energy, int(case["start"]), int(case["step"]),
                               int(case["count"]), int(case["refine"]))

    lines = (pathlib.Path(builddir) / "result.txt").read_text().split("\n")
    errors = 0
    blocks = 0
    i = 0
    while i < len(lines):
        parts = lines[i].split()
        i += 1
        if not parts:
            continue
        if parts[0] in ("aborted", "axierror"):
            print(f"block {parts[1]} {parts[0]}, done after {parts[3]} cycles")
            continue
        if parts[0] != "block":
            continue
        blocks += 1
        b, cycles, offset = int(parts[1]), int(parts[3]), int(parts[5])
        transforms = int(parts[11])
        print(f"block {b}: {cycles} cycles (grid {parts[7]}, refinement {parts[9]}), "
              f"refined offset {offset} "
              f"(true {float(case['cfo']) * 256:.1f}), model outcomes {sorted(outcomes)}, "
              f"refinement evaluations {sorted(set(outcomes.values()))}, {transforms} transforms")
        # A guessed point that the search did not take costs one transform, and there is at
        # most one guess for each refinement point.
        grid = max(int(case["count"]), 1)
        evals = [v for (gi, e), v in outcomes.items() if e == offset]
        if evals:
            needed = (grid + evals[0] + 1) * len(chans)
            if not needed <= transforms <= needed + evals[0]:
                errors += fail(f"block {b}: {transforms} transforms, the search needs {needed}")
        for ch in chans:
            info = int(lines[i].split()[2], 16)
            y_words = np.array([int(x, 16) for x in lines[i + 1].split()[2:]], dtype=np.int64)
            p_words = np.array([int(x, 16) for x in lines[i + 2].split()[2:]], dtype=np.int64)
            i += 3
            y_exp = np.int8(info & 0xff)
            cand = np.int8((info >> 8) & 0xff)
            flags = (info >> 16) & 0xffff
            info_offset = (info >> 64) & 0xffff
            info_offset -= (info_offset & 0x8000) << 1
            reserved = info >> 80
            noise_bits = (info >> 32) & 0xffffffff
            noise = np.frombuffer(np.uint32(noise_bits).tobytes(), dtype=np.float32)[0]
            if info_offset != offset or reserved != 0:
                errors += fail(f"block {b} ch {ch}: info offset {info_offset} reserved "
                               f"{reserved:x}, chosen offset {offset}")
            if (int(cand), info_offset) not in outcomes:
                errors += fail(f"block {b} ch {ch}: candidate {cand} offset {offset} not a "
                               f"model outcome")
                continue
            if flags != expect_flag:
                errors += fail(f"block {b} ch {ch}: flags {flags}, expected {expect_flag}")
            y_model = spectrum_at(w[ch], offset, n, lg, cp)
            y = to_complex(y_words) * 2.0 ** int(y_exp)
            peak = np.max(np.abs(np.concatenate([y_model.real, y_model.imag])))
            mant_peak = np.max(np.abs(np.concatenate([to_complex(y_words).real,
                                                      to_complex(y_words).imag])))
            if not 2 ** 14 <= mant_peak <= 2 ** 15 - 1:
                errors += fail(f"block {b} ch {ch}: largest Y mantissa {mant_peak} not normalized")
            err = y - y_model
            rms_db = 10 * np.log10(np.mean(np.abs(err) ** 2) / np.mean(np.abs(y_model) ** 2))
            peak_err = np.max(np.abs(np.concatenate([err.real, err.imag]))) / peak
            if rms_db > Y_RMS_DB or peak_err > Y_PEAK:
                errors += fail(f"block {b} ch {ch}: Y error {rms_db:.1f} dB rms, "
                               f"{peak_err:.2e} peak")
            s = ((2 * (sym[comb] & 1) - 1) + 1j * (2 * (sym[comb] >> 1) - 1)) / np.sqrt(2)
            pil_model = y_model[comb] / s
            pil = to_complex(p_words) * 2.0 ** int(y_exp)
            pil_err = np.max(np.abs(pil - pil_model)) / peak
            if pil_err > Y_PEAK:
                errors += fail(f"block {b} ch {ch}: pilot error {pil_err:.2e} of the peak")
            noise_model = np.mean(np.abs(y_model[nulls]) ** 2)
            noise_rel = abs(noise - noise_model) / noise_model
            if noise_rel > NOISE_REL:
                errors += fail(f"block {b} ch {ch}: noise {noise:.4e}, model {noise_model:.4e}")
            print(f"  ch {ch}: y_exp {y_exp} index {cand} flags {flags} Y {rms_db:.1f} dB rms "
                  f"{peak_err:.1e} peak, pilots {pil_err:.1e}, noise rel {noise_rel:.1e}")
    if blocks == 0:
        errors += fail("no block results")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(check(sys.argv[1], sys.argv[2]))
