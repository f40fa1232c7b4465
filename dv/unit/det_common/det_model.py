"""Floating-point reference of the preamble detector, and stimulus helpers."""
import math
import pathlib

import numpy as np

PHASES = 16
TAPS = 8
BASE_INDEX = 1000          # frame index of the first sample
HISTORY = 4096
PROFILE = 64               # hold window profile length
REACH = 32                 # profile alignment lags


# FRACTIONAL-DELAY TABLE
def fd_taps():
    table = np.zeros((PHASES, TAPS))
    for phase in range(PHASES):
        for tap in range(TAPS):
            x = tap - 3 - phase / PHASES
            sinc = 1.0 if x == 0 else math.sin(math.pi * x) / (math.pi * x)
            window = 0.42 + 0.5 * math.cos(math.pi * x / 4) + 0.08 * math.cos(math.pi * x / 2)
            table[phase, tap] = sinc * window
        table[phase] /= table[phase].sum()
    return table


FD = fd_taps()


# WAVEFORMS
def chirp(t, length, band=0.4):
    """Linear chirp from -band to +band cycles per sample over length samples."""
    return np.exp(2j * np.pi * (-band * t + band * t * t / length))


class PnWave:
    """Band-limited pseudo-noise defined by Fourier coefficients, so any delay is exact."""

    def __init__(self, length, rng, band=0.35):
        self.period = 2 * length + 64
        k = np.arange(self.period)
        freq = np.where(k < self.period // 2, k, k - self.period) / self.period
        coef = (rng.standard_normal(self.period) + 1j * rng.standard_normal(self.period))
        coef[np.abs(freq) > band] = 0
        self.coef = coef[np.abs(freq) <= band]
        self.freq = freq[np.abs(freq) <= band]
        self.scale = 1.0 / np.sqrt(np.sum(np.abs(self.coef) ** 2))

    def __call__(self, t, length=None):
        t = np.asarray(t, dtype=float)
        return self.scale * (np.exp(2j * np.pi * np.outer(t, self.freq)) @ self.coef)


def quantize_ref(wave, length, amplitude=100):
    values = wave(np.arange(length))
    values = values / np.max(np.abs(np.concatenate([values.real, values.imag])))
    re = np.clip(np.round(values.real * amplitude), -128, 127).astype(int)
    im = np.clip(np.round(values.imag * amplitude), -128, 127).astype(int)
    return re + 1j * im


def place(signal, wave, length, start, gain):
    """Adds wave(t - start) for 0 <= t - start < length to the signal."""
    first = max(int(math.floor(start)), 0)
    last = min(int(math.ceil(start + length)), len(signal))
    n = np.arange(first, last)
    t = n - start
    keep = (t >= 0) & (t < length)
    signal[n[keep]] += gain * wave(t[keep])


# MODE
class Mode:
    def __init__(self, mask=0x0F, pre_len=64, post_len=64, pre_bank=0, post_bank=0,
                 theta=16384, hold=16, l_nom=1000, margin=8, apply_at=0):
        self.mask = mask
        self.pre_len = pre_len
        self.post_len = post_len
        self.pre_bank = pre_bank
        self.post_bank = post_bank
        self.theta = theta
        self.hold = hold
        self.l_nom = l_nom
        self.margin = margin
        self.apply_at = apply_at

    def line(self):
        return (f"{self.apply_at} {self.mask} {self.pre_len} {self.post_len} {self.pre_bank} "
                f"{self.post_bank} {self.theta} {self.hold} {self.l_nom} {self.margin}")


def channel_sum(channels, mask):
    count = bin(mask).count("1")
    shift = 3 if count > 4 else 2 if count > 2 else 1 if count > 1 else 0
    re = np.zeros(channels.shape[0], dtype=np.int64)
    im = np.zeros(channels.shape[0], dtype=np.int64)
    for ch in range(8):
        if mask >> ch & 1:
            re += channels[:, ch].real.astype(np.int64)
            im += channels[:, ch].imag.astype(np.int64)
    return (re >> shift) + 1j * (im >> shift)


# DETECTOR REFERENCE
class Tracker:
    def __init__(self):
        self.state = "idle"
        self.best = None

    def push(self, pos, metric, cross, slot, hold, power=0.0):
        # hold window profile, from the first crossing until the peak is final
        if self.state == "idle" and cross:
            self.first = pos
            self.profile = {0: (power, metric)}
        elif self.state in ("hold", "capture") and pos - self.first < PROFILE:
            self.profile[pos - self.first] = (power, metric)
        if self.state in ("hold", "capture") and self.countdown > 0:
            self.countdown -= 1
        if self.state == "idle":
            if cross:
                self.state = "capture" if hold == 0 else "hold"
                self.best = (pos, metric)
                self.slot = slot
                self.hold_end = pos + hold
                self.countdown = 4
        elif self.state == "hold":
            if metric > self.best[1]:
                self.best = (pos, metric)
                self.countdown = 4
            if pos >= self.hold_end:
                self.state = "capture"
        if self.state == "capture" and self.countdown == 0:
            self.state = "done"

    def busy(self):
        return self.state in ("hold", "capture")


def align(pre_profile, pre_offset, post_profile, post_first, post_best):
    """Same-path rule: returns the postamble position on the preamble's path, or None."""
    a = [pre_profile.get(k, (0.0, 0.0))[0] for k in range(PROFILE)]
    b = [post_profile.get(k, (0.0, 0.0))[0] for k in range(PROFILE)]
    best = None
    for lag in range(-REACH, REACH + 1):
        score = sum(a[k] * b[k + lag] for k in range(PROFILE) if 0 <= k + lag < PROFILE)
        if best is None or score > best[0]:
            best = (score, lag)
    same = pre_offset + best[1]
    chosen = None
    for k in range(same - 2, same + 3):
        if 0 <= k <= PROFILE - 5 and k in post_profile:
            if chosen is None or post_profile[k][0] > post_profile[chosen][0]:
                chosen = k
    if chosen is None or post_first + chosen == post_best:
        return None
    return chosen


def fine_time(values, pos):
    """values: complex correlation at pos - 4 .. pos + 4; returns the peak time in samples."""
    powers = []
    for f in range(-16, 17):
        k = f // 16
        phase = f % 16
        acc = 0j
        for tap in range(TAPS):
            rel = k - 3 + tap
            if -4 <= rel <= 4:
                acc += FD[phase, tap] * values[rel + 4]
        powers.append(abs(acc) ** 2)
    best = int(np.argmax(powers))
    delta = 0.0
    if 0 < best < 32:
        y0, y1, y2 = powers[best - 1], powers[best], powers[best + 1]
        delta = 0.5 * (y0 - y2) / (y0 - 2 * y1 + y2)
    return pos + (best - 16 + delta) / 16


def detect(x, modes, refs, keep=None, disables=(), resets=()):
    """x: summed complex samples; modes: list of Mode (first applies at once);
    refs: {(table, bank): complex int array}. Returns a list of events."""
    n_samples = len(x)
    energy = np.abs(x) ** 2
    cumulative = np.concatenate([[0.0], np.cumsum(energy)])
    events = []
    slots = [None, None]
    older = 0
    last_closed = 1
    pre = Tracker()
    post = Tracker()
    corr = {0: {}, 1: {}}
    mode = modes[0]
    pending = list(modes[1:])

    def window_of(p, m):
        spread = (m.l_nom * 10486 >> 20) + 1
        return p + m.l_nom - spread - m.margin, p + m.l_nom + spread + m.margin

    def snapshot(which, best):
        # taken when the peak resolves, before a later mode can reuse the positions
        pos, metric = best
        values = [corr[which].get(pos + d, (0j, 0))[0] for d in range(-4, 5)]
        return pos, metric, values

    def blanked(pos):
        return any(s is not None and s["peak"] < pos < s["from"] for s in slots)

    fill_base = 0
    for n in range(n_samples):
        index = BASE_INDEX + n
        if n in disables:
            # disabling closes every open packet and restarts the history
            for i in range(2):
                if slots[i] is not None:
                    events.append(("timeout", i, slots[i]["to"]))
                    slots[i] = None
                    last_closed = i
            pre = Tracker()
            post = Tracker()
            fill_base = n
        if n in resets:
            # a reset closes packets without events
            slots = [None, None]
            older = 0
            last_closed = 1
            pre = Tracker()
            post = Tracker()
            fill_base = n
        if pending and n >= pending[0].apply_at and slots == [None, None] and pre.state == "idle":
            mode = pending.pop(0)
        fill = min(n - fill_base + 1, HISTORY + 1)
        pre_ref = refs[(0, mode.pre_bank)][:mode.pre_len]
        post_ref = refs[(1, mode.post_bank)][:mode.post_len]

        def correlate(which, ref):
            length = len(ref)
            window = x[n - length + 1:n + 1]
            c = np.sum(window * np.conj(ref))
            ex = cumulative[n + 1] - cumulative[n + 1 - length]
            eref = np.sum(np.abs(ref) ** 2)
            power = abs(c) ** 2
            metric = power / (ex * eref) if ex > 0 else 0.0
            cross = ex > 0 and power >= mode.theta / 65536 * ex * eref
            corr[which][index - length + 1] = (c, metric)
            return index - length + 1, metric, cross, power

        pos_pre = index - mode.pre_len + 1
        if fill > mode.pre_len and not blanked(pos_pre):
            pos, metric, cross, power = correlate(0, pre_ref)
            pre.push(pos, metric, cross, 0, mode.hold, power)

        pos_post = index - mode.post_len + 1
        active = any(s is not None and s["from"] - 8 <= pos_post <= s["to"] + mode.hold + 8
                     for s in slots)
        if fill > mode.post_len and active:
            pos, metric, cross, power = correlate(1, post_ref)
            hit = [s is not None and s["from"] <= pos <= s["to"] for s in slots]
            slot = older if all(hit) else (1 if hit[1] else 0)
            post.push(pos, metric, cross and any(hit), slot, mode.hold, power)

        # resolution, in the order of the hardware steps
        if post.state == "done" and not pre.busy():
            source = (1, post.best)
            if pre.state == "done" and abs(pre.best[0] - post.best[0]) <= 2:
                if pre.best[1] > post.best[1]:
                    source = (0, pre.best)
                pre.state = "idle"
            owner = slots[post.slot]
            if source[0] == 1 and owner["offset"] < PROFILE:
                moved = align(owner["profile"], owner["offset"], post.profile, post.first,
                              post.best[0])
                if moved is not None:
                    pos = post.first + moved
                    values = [corr[1][pos + d][0] if moved + d < 0 or (moved + d) in post.profile
                              else 0j for d in range(-4, 5)]
                    events.append(("post", post.slot, (pos, post.profile[moved][1], values)))
                else:
                    events.append(("post", post.slot, snapshot(*source)))
            else:
                events.append(("post", post.slot, snapshot(*source)))
            slots[post.slot] = None
            last_closed = post.slot
            post.state = "idle"
        if pre.state == "done" and not post.busy() and post.state != "done":
            if slots[0] is not None and slots[1] is not None:
                events.append(("drop", 0, snapshot(0, pre.best)))
            else:
                if slots[0] is None and slots[1] is None:
                    slot = 1 - last_closed
                else:
                    slot = 0 if slots[0] is None else 1
                low, high = window_of(pre.best[0], mode)
                older = 1 - slot if slots[1 - slot] is not None else slot
                slots[slot] = {"peak": pre.best[0], "from": low, "to": high,
                               "profile": dict(pre.profile), "offset": pre.best[0] - pre.first}
                events.append(("pre", slot, snapshot(0, pre.best)))
            pre.state = "idle"
        for i in range(2):
            s = slots[i]
            if s is not None and pos_post > s["to"] and not (
                    (post.busy() or post.state == "done") and post.slot == i):
                events.append(("timeout", i, s["to"]))
                slots[i] = None
                last_closed = i

    if keep is not None:
        keep.update(corr)
    result = []
    for kind, slot, what in events:
        if kind == "timeout":
            result.append((kind, slot, float(what), 0.0))
            continue
        pos, metric, values = what
        result.append((kind, slot, fine_time(values, pos), metric))
    return result


# FILES
KIND_CODE = {"pre": 0, "post": 1, "timeout": 2, "drop": 3}


def write_case(build, channels, gaps, modes, refs, tables, events, disables=(), resets=()):
    build = pathlib.Path(build)
    with open(build / "ctl.txt", "w") as f:
        stops = [(frame, cycles, 0) for frame, cycles in disables]
        stops += [(frame, cycles, 1) for frame, cycles in resets]
        for frame, cycles, kind in sorted(stops):
            f.write(f"{frame} {cycles} {kind}\n")
    with open(build / "cfg.txt", "w") as f:
        f.write(f"{len(modes)}\n")
        for mode in modes:
            f.write(mode.line() + "\n")
    with open(build / "tbl.txt", "w") as f:
        words = []
        for (table, bank), values in tables.items():
            for addr, v in enumerate(values):
                data = (int(v.real) & 0xFF) | ((int(v.imag) & 0xFF) << 8)
                words.append(f"{table} {bank} {addr} {data}")
        f.write(f"{len(words)}\n" + "\n".join(words) + "\n")
    with open(build / "bb.txt", "w") as f:
        f.write(f"{len(channels)}\n")
        for n in range(len(channels)):
            parts = [str(gaps[n])]
            for ch in range(8):
                parts.append(str(int(channels[n, ch].real)))
                parts.append(str(int(channels[n, ch].imag)))
            f.write(" ".join(parts) + "\n")
    with open(build / "expected.txt", "w") as f:
        for kind, slot, t, metric in events:
            f.write(f"{KIND_CODE[kind]} {slot} {t:.6f} {metric:.6f}\n")


def make_channels(signal, rng, snr_db=None, mask=0x0F, scale=2000.0):
    """Same signal on every channel in the mask, independent noise, 16-bit integers."""
    n = len(signal)
    channels = np.zeros((n, 8), dtype=complex)
    noise_sigma = 0.0 if snr_db is None else 10 ** (-snr_db / 20)
    for ch in range(8):
        noise = noise_sigma / math.sqrt(2) * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
        value = scale * (signal + noise) if mask >> ch & 1 else scale * noise
        channels[:, ch] = np.clip(np.round(value.real), -32768, 32767) + \
            1j * np.clip(np.round(value.imag), -32768, 32767)
    return channels


def check(build, t_tolerance=1 / 16):
    build = pathlib.Path(build)
    expected = [line.split() for line in (build / "expected.txt").read_text().split("\n") if line]
    got = [line.split() for line in (build / "events.txt").read_text().split("\n") if line]
    ok = True
    if len(expected) != len(got):
        print(f"event count {len(got)}, expected {len(expected)}")
        ok = False
    worst = 0.0
    for i, (e, g) in enumerate(zip(expected, got)):
        kind, slot, t, metric = int(e[0]), int(e[1]), float(e[2]), float(e[3])
        g_kind, g_slot, g_t, g_metric = int(g[0]), int(g[1]), int(g[2], 16) / 256, int(g[3]) / 65536
        line = f"event {i}: kind {g_kind} slot {g_slot} t {g_t:.4f} metric {g_metric:.4f}"
        line += f" | expected kind {kind} slot {slot} t {t:.4f} metric {metric:.4f}"
        bad = g_kind != kind or g_slot != slot
        if kind == 2:
            bad |= abs(g_t - t) > 0
        else:
            error = abs(g_t - t)
            worst = max(worst, error)
            bad |= error > t_tolerance
            bad |= abs(g_metric - min(metric, 65535 / 65536)) > 0.01 * metric + 4 / 65536
        print(("MISMATCH " if bad else "") + line)
        ok &= not bad
    print(f"worst peak time error {worst * 256:.2f}/256 sample")
    return ok
