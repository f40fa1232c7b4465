import json
import pathlib
import sys
from dataclasses import dataclass, field, asdict
from fractions import Fraction

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "scripts"))
import design_rs_proto as proto_design  # noqa: E402

ONE = 1 << 32
SENTINEL = 0x5A5AA5A5

# RTL against the float model, in output LSBs per component. The CORDIC rounds each rotated
# input to 1 LSB and the filter sums about 1.2 times that, coefficient interpolation
# rounds to 2^-18 per tap, and the output rounds by half an LSB.
MAX_ERROR_LSB = 4.0
RMS_ERROR_LSB = 1.5


@dataclass
class Case:
    n_log2: int = 7
    lg: int = 16
    taps: int = 16
    osr_log2: int = 1
    ring_log2: int = 16
    nblk: int = 2
    chan_mask: int = 0xFF
    rs_bank: int = 1
    ring_base: int = 0x10_0000_0000
    scratch_base: int = 0x20_0000_0000
    rs_start: int = 0              # 48.32
    rs_step: int = 2 * ONE         # 4.32
    cd_step: int = 0               # signed 0.32
    t_pre: int = 0                 # 1/256 frames
    commit_start: int = 0
    commit_period: int = 0
    abort_blk: int = -1
    abort_delay: int = 0
    lat_min: int = 2
    lat_max: int = 24
    ready_pct: int = 70
    valid_pct: int = 80
    cycle_budget: int = 0
    margin: int = 16
    preload_from: int = -1         # first frame written to the ring, if earlier than needed
    signal: str = "noise"
    tones: list = field(default_factory=list)   # (cycles per frame, amplitude, channel or -1)
    amplitude: float = 6000.0
    seed: int = 1

    @property
    def count(self):
        return (1 << self.n_log2) + self.lg

    @property
    def osr(self):
        return 1 << self.osr_log2


def positions(case, first_output, number):
    """Exact input positions of outputs, in units of 2^-32 frames."""
    return [case.rs_start + (first_output + n) * case.rs_step for n in range(number)]


def block_frames(case, blk):
    """First and last ring frame that block blk reads."""
    first_pos = case.rs_start + blk * case.count * case.rs_step
    last_pos = first_pos + (case.count - 1) * case.rs_step
    return (first_pos >> 32) - (case.taps - 1) // 2, (last_pos >> 32) + case.taps // 2


def make_input(case, first, count):
    """Frames first to first + count - 1 for eight channels, complex int16."""
    rng = np.random.default_rng(case.seed)
    frames = np.arange(first, first + count)
    if case.signal == "noise":
        from scipy import signal
        lowpass = signal.firwin(129, 0.8 / case.osr)
        raw = rng.standard_normal((count + 256, 8)) + 1j * rng.standard_normal((count + 256, 8))
        shaped = signal.lfilter(lowpass, 1.0, raw, axis=0)[256:]
        shaped *= case.amplitude / np.sqrt(np.mean(np.abs(shaped) ** 2))
    else:
        shaped = np.zeros((count, 8), dtype=complex)
        for ch in range(8):
            for freq, amp, only in case.tones:
                phase = rng.uniform(0, 2 * np.pi)
                if only < 0 or only == ch:
                    shaped[:, ch] += amp * np.exp(1j * (2 * np.pi * freq * frames + phase))
    # The carrier Doppler that the resampler removes is put on here.
    if case.cd_step:
        i0 = case.t_pre >> 8
        turns = ((case.cd_step * (frames - i0)) % ONE) / ONE
        shaped = shaped * np.exp(2j * np.pi * turns)[:, None]
    re = np.clip(np.round(shaped.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(shaped.imag), -32768, 32767).astype(np.int64)
    return re + 1j * im


def prototype(case):
    proto_q = proto_design.quantize(proto_design.design(case.osr, case.taps))
    return proto_q, proto_design.table(proto_q, case.taps)


def model_block(case, table, ring_first, ring, blk):
    """Float model: rotate by the exact ramp, then the polyphase sum with exact phases."""
    coef = table.astype(float) / 2 ** proto_design.COEF_FRAC
    i0 = case.t_pre >> 8
    out = np.zeros((case.count, 8), dtype=complex)
    for n, pos in enumerate(positions(case, blk * case.count, case.count)):
        base = pos >> 32
        mu = pos & (ONE - 1)
        phase = mu >> 26
        weight = (mu & ((1 << 26) - 1)) / (1 << 26)
        taps = np.arange(case.taps)
        c = coef[phase, :case.taps] * (1 - weight) + coef[phase + 1, :case.taps] * weight
        frames = base + case.taps // 2 - taps
        turns = ((-case.cd_step * (frames - i0)) % ONE) / ONE
        x = ring[frames - ring_first] * np.exp(2j * np.pi * turns)[:, None]
        out[n] = c @ x
    return out


def write_case(builddir, case, nblk_model=None):
    """Write cfg.txt, ring.hex, proto.hex and case.npz for the bench and check.py."""
    builddir = pathlib.Path(builddir)
    proto_q, table = prototype(case)
    spans = [block_frames(case, b) for b in range(case.nblk)]
    ring_first = spans[0][0] - case.margin
    if case.preload_from >= 0:
        ring_first = min(ring_first, case.preload_from)
    ring_last = spans[-1][1] + case.margin
    ring = make_input(case, ring_first, ring_last - ring_first + 1)

    with open(builddir / "cfg.txt", "w") as f:
        f.write(f"{case.n_log2} {case.lg} {case.taps} {case.osr_log2} {case.ring_log2} "
                f"{case.nblk} {case.chan_mask:x} {case.rs_bank}\n")
        f.write(f"{case.ring_base:x} {case.scratch_base:x} {case.rs_start:x} {case.rs_step:x} "
                f"{case.cd_step & (ONE - 1):x} {case.t_pre:x}\n")
        commit_start = case.commit_start if case.commit_period else ring_first
        f.write(f"{ring_first} {len(ring)} {commit_start} {case.commit_period} "
                f"{case.abort_blk} {case.abort_delay}\n")
        f.write(f"{case.lat_min} {case.lat_max} {case.ready_pct} {case.valid_pct} "
                f"{case.cycle_budget}\n")
        for first, last in spans:
            f.write(f"{first} {last}\n")

    with open(builddir / "ring.hex", "w") as f:
        for frame in ring:
            words = [(int(s.imag) & 0xFFFF) << 16 | (int(s.real) & 0xFFFF) for s in frame]
            value = 0
            for ch, word in enumerate(words):
                value |= word << (32 * ch)
            f.write(f"{value:064x}\n")

    with open(builddir / "proto.hex", "w") as f:
        for value in table.reshape(-1):
            f.write(f"{int(value) & 0x3FFFF:05x}\n")

    blocks = case.nblk if nblk_model is None else nblk_model
    expect = np.stack([model_block(case, table, ring_first, ring, b) for b in range(blocks)])
    np.savez(builddir / "case.npz", expect=expect, ring=ring, ring_first=ring_first,
             proto=proto_q, table=table)
    with open(builddir / "case.json", "w") as f:
        json.dump(asdict(case), f)
    return ring_first, ring, proto_q, table, expect


def read_outputs(builddir, case):
    """Scratch dump as {label: array [channel, sample]} of int words."""
    dump = {}
    stride = ((case.count * 4 + 255) // 256) * 256 // 4
    with open(pathlib.Path(builddir) / "out.txt") as f:
        for line in f:
            label, ch, m, word = line.split()
            label, ch, m = int(label), int(ch), int(m)
            if label not in dump:
                dump[label] = np.zeros((8, stride), dtype=np.int64)
            dump[label][ch, m] = int(word, 16)
    return dump


def to_complex(words):
    re = words & 0xFFFF
    im = (words >> 16) & 0xFFFF
    re = np.where(re >= 0x8000, re - 0x10000, re)
    im = np.where(im >= 0x8000, im - 0x10000, im)
    return re + 1j * im


def compare(case, expect, dump, labels, blocks=None):
    """Check every written sample against the model and every unwritten word for the sentinel.

    Dump label labels[i] holds model block blocks[i] (the same index by default).
    """
    failures = []
    worst = 0.0
    sq = []
    blocks = labels if blocks is None else blocks
    if not labels:
        failures.append("no block was dumped")
    for label, blk in zip(labels, blocks):
        if label not in dump:
            failures.append(f"block {label} missing from the dump")
            continue
        words = dump[label]
        for ch in range(8):
            if not (case.chan_mask >> ch) & 1:
                if np.any(words[ch] != SENTINEL):
                    failures.append(f"block {label} channel {ch} is masked but written")
                continue
            if np.any(words[ch, case.count:] != SENTINEL):
                failures.append(f"block {label} channel {ch} written past sample {case.count}")
            got = to_complex(words[ch, :case.count])
            want = expect[blk, :, ch]
            want_q = np.clip(want.real, -32768, 32767) + 1j * np.clip(want.imag, -32768, 32767)
            err = np.concatenate([(got - want_q).real, (got - want_q).imag])
            worst = max(worst, float(np.max(np.abs(err))))
            sq.append(err ** 2)
            if np.max(np.abs(err)) > MAX_ERROR_LSB:
                bad = int(np.argmax(np.abs(got - want_q)))
                failures.append(f"block {label} channel {ch} sample {bad}: got {got[bad]}, "
                                f"model {want[bad]:.2f}")
    rms = float(np.sqrt(np.mean(np.concatenate(sq)))) if sq else 0.0
    print(f"largest error {worst:.2f} LSB, rms {rms:.3f} LSB "
          f"(bounds {MAX_ERROR_LSB} and {RMS_ERROR_LSB})")
    if rms > RMS_ERROR_LSB:
        failures.append(f"rms error {rms:.3f} LSB")
    return failures


def load_case(builddir):
    with open(pathlib.Path(builddir) / "case.json") as f:
        return Case(**json.load(f))


def check_positions(builddir, case, labels, blocks=None):
    """The accumulator after each block must equal rs_start + (b + 1)(N + Lg) step exactly."""
    blocks = labels if blocks is None else blocks
    failures = []
    seen = {}
    with open(pathlib.Path(builddir) / "pos.txt") as f:
        for line in f:
            label, value = line.split()
            seen[int(label)] = int(value, 16)
    for label, blk in zip(labels, blocks):
        want = case.rs_start + (blk + 1) * case.count * case.rs_step
        if seen.get(label) != want:
            failures.append(f"accumulator after block {label}: {seen.get(label)} != {want}")
    return failures


def load_run(builddir):
    """The case, the arrays of case.npz and the design's outputs."""
    case = load_case(builddir)
    return case, np.load(pathlib.Path(builddir) / "case.npz"), read_outputs(builddir, case)


def check_blocks(builddir):
    """Outputs and accumulator of every block against the model; the exit status."""
    case, data, dump = load_run(builddir)
    labels = list(range(case.nblk))
    failures = compare(case, data["expect"], dump, labels)
    failures += check_positions(builddir, case, labels)
    return finish(failures)


def check_rerun(builddir, unfinished):
    """Block 0 runs before the cut (label 0) and again as a fresh job after it (label 100).
    Block 1, which the cut ends, must not be reported finished. The exit status."""
    case, data, dump = load_run(builddir)
    failures = compare(case, data["expect"], dump, [0, 100], [0, 0])
    failures += check_positions(builddir, case, [0, 100], [0, 0])
    if 1 in dump:
        failures.append(unfinished)
    return finish(failures)


def exact_ratio_step(osr, ratio):
    """Step in 2^-32 units for an exact rational OSR (1 + a), and whether it is exact."""
    value = Fraction(osr) * ratio * ONE
    return round(value), value.denominator == 1


def tone_amplitude(samples, freq):
    """Amplitude of a complex tone at freq cycles per sample, Blackman-Harris weighted."""
    from scipy.signal.windows import blackmanharris
    weight = blackmanharris(len(samples))
    ramp = np.exp(-2j * np.pi * freq * np.arange(len(samples)))
    return abs(np.sum(samples * weight * ramp)) / np.sum(weight)


def output_frequency(case, per_frame):
    """Where a tone at per_frame cycles per frame appears at the output, in (-0.5, 0.5]."""
    value = per_frame * case.rs_step / ONE
    return value - np.round(value)


def finish(failures):
    for failure in failures:
        print("FAIL:", failure)
    if failures:
        return 1
    print("check passed")
    return 0
