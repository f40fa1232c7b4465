import pathlib
import struct
import sys

import numpy as np

NUM_CH = 8
INFO_BYTES = 512
MAX_PATHS = 63

MODULATIONS = {"bpsk": 0, "qpsk": 1, "16qam": 2, "64qam": 3}
BITS = {0: 1, 1: 2, 2: 4, 3: 6}

# Gray levels per axis from the Constellations table, first bit first.
AXIS_LEVELS = {
    0: {(0,): -1, (1,): 1},
    1: {(0,): -1, (1,): 1},
    2: {(0, 0): -3, (0, 1): -1, (1, 1): 1, (1, 0): 3},
    3: {(0, 0, 0): -7, (0, 0, 1): -5, (0, 1, 1): -3, (0, 1, 0): -1,
        (1, 1, 0): 1, (1, 1, 1): 3, (1, 0, 1): 5, (1, 0, 0): 7},
}
SCALE = {0: 1.0, 1: 1 / np.sqrt(2), 2: 1 / np.sqrt(10), 3: 1 / np.sqrt(42)}


def constellation(mod):
    """Points and their bit labels, b0 first."""
    bits = BITS[mod]
    points, labels = [], []
    for word in range(2 ** bits):
        label = tuple((word >> (bits - 1 - i)) & 1 for i in range(bits))
        if mod == 0:
            point = AXIS_LEVELS[0][label] + 0j
        else:
            half = bits // 2
            point = AXIS_LEVELS[mod][label[:half]] + 1j * AXIS_LEVELS[mod][label[half:]]
        points.append(point * SCALE[mod])
        labels.append(label)
    return np.array(points), np.array(labels)


def f32(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def from_f32(word):
    return struct.unpack("<f", struct.pack("<I", word & 0xFFFFFFFF))[0]


def align256(value):
    return (value + 255) & ~255


class Layout:
    def __init__(self, n, lg, pilots):
        self.n = n
        self.rs = align256((n + lg) * 4)
        self.y = align256(n * 4)
        self.pilot = align256(pilots * 4)

    def off_info(self, slot):
        return slot * 256

    def off_y(self, slot, ch):
        return INFO_BYTES + self.rs * 16 + self.y * (slot * 8 + ch)

    def off_h(self, slot, ch):
        return INFO_BYTES + (self.rs + self.y + self.pilot) * 16 + self.y * (slot * 8 + ch)


def quantize(values, headroom=14):
    """16-bit mantissas and one exponent, value = mantissa * 2^exp."""
    peak = max(np.max(np.abs(values.real)), np.max(np.abs(values.imag)), 1e-30)
    exp = int(np.ceil(np.log2(peak))) - headroom
    re = np.clip(np.round(values.real / 2.0 ** exp), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(values.imag / 2.0 ** exp), -32768, 32767).astype(np.int64)
    return re, im, exp


def build_map(rng, n):
    """Null band edges and DC, a pilot comb, data elsewhere. 2 bits kind, 2 bits pilot symbol."""
    kind = np.full(n, 2, dtype=np.int64)
    edge = n // 16
    kind[:1] = 0
    kind[n // 2 - edge:n // 2 + edge] = 0
    dp = 4
    k0 = 2
    for k in range(k0, n, dp):
        if kind[k] == 2:
            kind[k] = 1
    kind[rng.random(n) < 0.03] = 0
    symbol = rng.integers(0, 4, n)
    return kind | (np.where(kind == 1, symbol, 0) << 2)


def channel(rng, n, taps=6):
    delays = rng.integers(0, n // 8, taps)
    gains = (rng.normal(size=taps) + 1j * rng.normal(size=taps)) / np.sqrt(2 * taps)
    k = np.arange(n)
    return np.exp(-2j * np.pi * np.outer(k, delays) / n) @ gains


class Block:
    pass


def make_block(rng, job, blk, slot):
    n = job["n"]
    mod = job["mod"]
    points, _ = constellation(mod)
    b = Block()
    b.blk, b.slot, b.mask = blk, slot, job["mask"]
    b.sym_index = rng.integers(0, len(points), n)
    s = points[b.sym_index]
    b.y_re = np.zeros((NUM_CH, n), dtype=np.int64)
    b.y_im = np.zeros_like(b.y_re)
    b.h_re = np.zeros_like(b.y_re)
    b.h_im = np.zeros_like(b.y_re)
    b.y_exp = np.zeros(NUM_CH, dtype=np.int64)
    b.h_exp = np.zeros(NUM_CH, dtype=np.int64)
    b.noise = np.zeros(NUM_CH)
    b.cfo_index = int(rng.integers(-16, 16))
    b.cfo_offset = int(rng.integers(-32768, 32768))
    b.mismatch = rng.integers(0, 2, NUM_CH) * (rng.random() < 0.5)
    b.paths = rng.integers(1, 33, NUM_CH)
    for c in range(NUM_CH):
        if not (job["mask"] >> c) & 1:
            # a dead channel: no noise and a large signal, so it would dominate if it were used
            b.noise[c] = 0.0
            b.y_re[c] = rng.integers(-30000, 30000, n)
            b.y_im[c] = rng.integers(-30000, 30000, n)
            b.h_re[c] = rng.integers(-30000, 30000, n)
            b.h_im[c] = rng.integers(-30000, 30000, n)
            b.y_exp[c] = int(rng.integers(-20, -5))
            b.h_exp[c] = int(rng.integers(-20, -5))
            continue
        snr_db = rng.uniform(3, 25)
        h = channel(rng, n) * 2.0 ** rng.uniform(-3, 3)
        sigma2 = np.mean(np.abs(h) ** 2) / 10 ** (snr_db / 10)
        noise = np.sqrt(sigma2 / 2) * (rng.normal(size=n) + 1j * rng.normal(size=n))
        y = h * s + noise
        b.h_re[c], b.h_im[c], b.h_exp[c] = quantize(h, int(rng.integers(12, 15)))
        b.y_re[c], b.y_im[c], b.y_exp[c] = quantize(y, int(rng.integers(12, 15)))
        b.noise[c] = from_f32(f32(sigma2))
    apply_edits(job, b)
    return b


def apply_edits(job, b):
    """Edits of the job's blocks, each (block, channel, field, value). The field is paths, noise
    or noise_pow2, which scales the noise variance by 2^value."""
    for blk, channel, field, value in job.get("edits", ()):
        if blk != b.blk:
            continue
        if field == "paths":
            b.paths[channel] = value
        elif field == "noise_pow2":
            b.noise[channel] *= 2.0 ** value
        elif field == "noise":
            b.noise[channel] = value
        else:
            raise ValueError(f"unknown block edit {field}")


def reference(job, b):
    """MMSE combining and max-log LLRs in double precision from the stored values."""
    mapk = job["map"]
    data = np.nonzero((mapk & 3) == 2)[0]
    num = np.zeros(len(data), dtype=complex)
    den = np.zeros(len(data))
    for c in range(NUM_CH):
        if not (b.mask >> c) & 1:
            continue
        y = (b.y_re[c][data] + 1j * b.y_im[c][data]) * 2.0 ** b.y_exp[c]
        h = (b.h_re[c][data] + 1j * b.h_im[c][data]) * 2.0 ** b.h_exp[c]
        # zero noise is taken as 2^-127
        noise = b.noise[c] if b.noise[c] > 0 else 2.0 ** -127
        num += np.conj(h) * y / noise
        den += np.abs(h) ** 2 / noise
    with np.errstate(invalid="ignore", divide="ignore"):
        x = np.where(den > 0, num / np.where(den > 0, den, 1), 0)
    points, labels = constellation(job["mod"])
    dist = np.abs(x[:, None] - points[None, :]) ** 2
    bits = BITS[job["mod"]]
    llr = np.zeros((len(data), bits))
    for i in range(bits):
        ones = labels[:, i] == 1
        llr[:, i] = dist[:, ones].min(axis=1) - dist[:, ~ones].min(axis=1)
    gain = job["gain"] / 256.0
    return x, den, (llr * den[:, None] * gain).reshape(-1)


def memory_words(job, b):
    """Scratch words of one block as {address: 128-bit int}."""
    lay = Layout(job["n"], job["lg"], job["pilots"])
    base = job["scratch"]
    words = {}
    for c in range(NUM_CH):
        cfo = (int(b.y_exp[c]) & 0xFF) | ((b.cfo_index & 0xFF) << 8) | (int(b.mismatch[c]) << 16) \
            | (f32(b.noise[c]) << 32) | ((b.cfo_offset & 0xFFFF) << 64) | (0xDEAD << 96)
        omp = (int(b.h_exp[c]) & 0xFF) | (int(b.paths[c]) << 16)
        words[base + lay.off_info(b.slot) + 16 * c] = cfo
        words[base + lay.off_info(b.slot) + 16 * (8 + c)] = omp
        for name, re, im in (("y", b.y_re[c], b.y_im[c]), ("h", b.h_re[c], b.h_im[c])):
            offset = lay.off_y(b.slot, c) if name == "y" else lay.off_h(b.slot, c)
            for beat in range(job["n"] // 4):
                word = 0
                for lane in range(4):
                    e = 4 * beat + lane
                    word |= ((int(re[e]) & 0xFFFF) | ((int(im[e]) & 0xFFFF) << 16)) << (32 * lane)
                words[base + offset + 16 * beat] = word
    return words


def choose_gain(job, blocks):
    """An 8.8 gain that puts the median LLR near 30, so most values stay unsaturated."""
    values = []
    for b in blocks:
        probe = dict(job, gain=256)
        values.append(np.abs(reference(probe, b)[2]))
    median = np.median(np.concatenate(values))
    return int(np.clip(round(256 * 30 / max(median, 1e-9)), 1, 65535))


def write_case(builddir, seed, jobs_spec):
    """jobs_spec: list of dicts with n, mod, mask, nblk and optional flags."""
    rng = np.random.default_rng(seed)
    builddir = pathlib.Path(builddir)
    jobs, lines, mem_lines = [], [], []
    block_id = 0
    for j, spec in enumerate(jobs_spec):
        n = spec["n"]
        job = dict(spec)
        job["mod"] = MODULATIONS[spec["mod"]]
        job["lg"] = n // 8
        job["pilots"] = n // 4
        job["map_bank"] = int(rng.integers(0, 2))
        job["map"] = build_map(rng, n)
        job["scratch"] = 0x1000_0000 + j * 0x0100_0000 + int(rng.integers(0, 16)) * 0x1000
        job["cfo_start"] = int(rng.integers(-2000, 2000))
        job["cfo_step"] = int(rng.integers(1, 128))
        job["stats"] = spec.get("stats", 1)
        job["snap"] = spec.get("snap", 1)
        job["abort_block"] = spec.get("abort_block", -1)
        job["abort_delay"] = spec.get("abort_delay", -1 if "abort_state" in spec else 0)
        job["error_block"] = spec.get("error_block", -1)
        job["abort_state"] = spec.get("abort_state", "-")
        blocks = []
        for blk in range(spec["nblk"]):
            blocks.append(make_block(rng, job, blk, blk % 2))
        job["gain"] = spec.get("gain", choose_gain(job, blocks))
        job["blocks"] = blocks
        jobs.append(job)
        lines.append("job %d %d %d %d %d %d %d %d %d %x %d %d %d %d %d %s" % (
            n.bit_length() - 1, job["lg"], job["pilots"], job["mod"], job["gain"], job["stats"],
            job["snap"], job["map_bank"], job["cfo_start"] & 0xFFFF, job["scratch"], job["cfo_step"],
            spec["nblk"], job["abort_block"], job["abort_delay"], job["error_block"],
            job["abort_state"]))
        for b in blocks:
            lines.append("blk %d %d %x %d" % (b.blk, b.slot, b.mask, block_id))
            for addr, word in sorted(memory_words(job, b).items()):
                mem_lines.append("%d %x %032x" % (block_id, addr, word))
            block_id += 1
    lines.append("end")
    (builddir / "jobs.txt").write_text("\n".join(lines) + "\n")
    (builddir / "mem.txt").write_text("\n".join(mem_lines) + "\n")
    # both banks for every job, the job's own bank holding its map and the other bank noise
    maps = rng.integers(0, 16, (len(jobs), 2, 8192))
    for j, job in enumerate(jobs):
        maps[j, job["map_bank"], :] = 0
        maps[j, job["map_bank"], :job["n"]] = job["map"]
    (builddir / "map.txt").write_text("\n".join("%x" % v for v in maps.reshape(-1)) + "\n")
    return jobs


# CHECKS
def read_outputs(builddir):
    builddir = pathlib.Path(builddir)
    llr, stats, snap, done = {}, {}, {}, []
    for line in (builddir / "llr_out.txt").read_text().split("\n"):
        if line.strip():
            f = line.split()
            job, count, last = int(f[0]), int(f[1]), int(f[2])
            data = [int(v, 16) for v in f[3:3 + count]]
            llr.setdefault(job, []).append((data, last))
    for line in (builddir / "stats_out.txt").read_text().split("\n"):
        if line.strip():
            f = line.split()
            stats.setdefault(int(f[0]), []).append([int(v, 16) for v in f[1:]])
    for line in (builddir / "snap_out.txt").read_text().split("\n"):
        if line.strip():
            f = line.split()
            snap.setdefault(int(f[0]), []).append((from_f32(int(f[1], 16)), from_f32(int(f[2], 16))))
    for line in (builddir / "done_out.txt").read_text().split("\n"):
        if line.strip():
            done.append([int(v) for v in line.split()])
    return llr, stats, snap, done


def signed8(v):
    return v - 256 if v >= 128 else v


class Checker:
    def __init__(self):
        self.errors = 0
        self.max_error = 0.0
        self.max_x_error = 0.0
        self.checked = 0

    def fail(self, text):
        self.errors += 1
        if self.errors <= 20:
            print("MISMATCH", text)

    def llrs(self, job_index, got, ref_float):
        ref = np.clip(np.round(ref_float), -127, 127)
        for i, (g, rf, r) in enumerate(zip(got, ref_float, ref)):
            self.checked += 1
            if abs(rf) >= 127.5:
                if g != int(r):
                    self.fail("job %d LLR %d: %d, expected saturation to %d (%.2f)" % (job_index, i, g, r, rf))
            else:
                self.max_error = max(self.max_error, abs(g - rf))
                if abs(g - r) > 1:
                    self.fail("job %d LLR %d: %d, expected %d (%.3f)" % (job_index, i, g, r, rf))


def check_case(builddir, jobs):
    llr, stats, snap, done = read_outputs(builddir)
    chk = Checker()
    for j, job in enumerate(jobs):
        refs = [reference(job, b) for b in job["blocks"]]
        ref_llr = np.concatenate([r[2] for r in refs])
        words = llr.get(j, [])
        got = [signed8(v) for data, _ in words for v in data]
        aborted = job["abort_block"] >= 0
        if aborted:
            if len(got) > len(ref_llr):
                chk.fail("job %d: %d LLRs after abort, more than the %d of the job" % (j, len(got), len(ref_llr)))
            chk.llrs(j, got, ref_llr[:len(got)])
            print("job %d aborted after %d of %d LLRs" % (j, len(got), len(ref_llr)))
            continue
        if len(got) != len(ref_llr):
            chk.fail("job %d: %d LLRs, expected %d" % (j, len(got), len(ref_llr)))
            continue
        lasts = [last for _, last in words]
        if job["error_block"] >= 0:
            # read data of the failed block is undefined, so only the stream shape is checked
            if lasts.count(1) != 1 or lasts[-1] != 1:
                chk.fail("job %d: last flag on words %s" % (j, [i for i, v in enumerate(lasts) if v]))
            print("job %d with a read error: %d LLRs and the last flag checked" % (j, len(got)))
            continue
        chk.llrs(j, got, ref_llr)
        if lasts.count(1) != 1 or lasts[-1] != 1:
            chk.fail("job %d: last flag on words %s" % (j, [i for i, v in enumerate(lasts) if v]))
        for i, (data, _) in enumerate(words[:-1]):
            if len(data) != 16:
                chk.fail("job %d: word %d holds %d LLRs before the last word" % (j, i, len(data)))
        # snapshot
        if job["snap"]:
            ref_x = np.concatenate([r[0] for r in refs])
            got_x = np.array([complex(re, im) for re, im in snap.get(j, [])])
            if len(got_x) != len(ref_x):
                chk.fail("job %d: %d snapshot symbols, expected %d" % (j, len(got_x), len(ref_x)))
            else:
                err = np.abs(got_x - ref_x)
                if len(err):
                    chk.max_x_error = max(chk.max_x_error, float(np.max(err / np.maximum(np.abs(ref_x), 1e-3))))
                bad = np.nonzero(err > 2.0 ** -15 * np.abs(ref_x) + 2.0 ** -18)[0]
                for i in bad[:5]:
                    chk.fail("job %d symbol %d: %s, expected %s" % (j, i, got_x[i], ref_x[i]))
        elif snap.get(j):
            chk.fail("job %d: snapshot symbols with snap_enable clear" % j)
        # statistics
        if job["stats"]:
            got_stats = stats.get(j, [])
            if len(got_stats) != len(job["blocks"]):
                chk.fail("job %d: %d statistics records, expected %d" % (j, len(got_stats), len(job["blocks"])))
                continue
            for b, r, st in zip(job["blocks"], refs, got_stats):
                check_stats(chk, j, job, b, r, st)
        elif stats.get(j):
            chk.fail("job %d: statistics with stats_enable clear" % j)
    return chk, done


def check_stats(chk, j, job, b, ref, st):
    blk, cfo_index, cfo_offset, mismatch = st[0], st[1], st[2], st[3]
    paths = st[4:12]
    noise = st[12:20]
    post_snr = from_f32(st[20])
    mask = [(b.mask >> c) & 1 for c in range(NUM_CH)]
    if blk != b.blk:
        chk.fail("job %d: statistics block %d, expected %d" % (j, blk, b.blk))
    if cfo_index != (b.cfo_index & 0xFF):
        chk.fail("job %d block %d: cfo index %d, expected %d" % (j, b.blk, cfo_index, b.cfo_index))
    offset = b.cfo_offset & 0xFFFF
    if cfo_offset != offset:
        chk.fail("job %d block %d: cfo offset %x, expected %x" % (j, b.blk, cfo_offset, offset))
    if mismatch != int(any(b.mismatch[c] and mask[c] for c in range(NUM_CH))):
        chk.fail("job %d block %d: map mismatch %d" % (j, b.blk, mismatch))
    for c in range(NUM_CH):
        # Counts above 63 in the 16-bit info field read as 63 in the record.
        want_paths = min(int(b.paths[c]), MAX_PATHS) if mask[c] else 0
        if paths[c] != want_paths:
            chk.fail("job %d block %d: paths[%d] %d, expected %d" % (j, b.blk, c, paths[c], want_paths))
        if mask[c]:
            # Zero noise counts as 2^-127, and an infinite one saturates the signed 8.8 field.
            variance = b.noise[c] if b.noise[c] > 0 else 2.0 ** -127
            want = min(np.log2(variance) * 256, 32767)
            got = noise[c] - 65536 if noise[c] >= 32768 else noise[c]
            if abs(got - want) > 2:
                chk.fail("job %d block %d: noise[%d] %d, expected %.1f" % (j, b.blk, c, got, want))
        elif noise[c] != 0:
            chk.fail("job %d block %d: noise of masked channel %d is %d" % (j, b.blk, c, noise[c]))
    # The sum saturates at the largest float value, as the specification's special cases say.
    want_snr = min(float(np.sum(ref[1])), float(np.finfo(np.float32).max))
    if abs(post_snr - want_snr) > 1e-3 * want_snr:
        chk.fail("job %d block %d: post_snr %g, expected %g" % (j, b.blk, post_snr, want_snr))


def main_gen(spec_fn):
    builddir, seed = sys.argv[1], int(sys.argv[2])
    write_case(builddir, seed, spec_fn(np.random.default_rng(seed + 1000)))


def main_check(spec_fn, extra=None):
    builddir, seed = sys.argv[1], int(sys.argv[2])
    rng_jobs = rebuild(builddir, seed, spec_fn)
    chk, done = check_case(builddir, rng_jobs)
    if extra is not None:
        extra(chk, rng_jobs, done)
    print("checked %d LLRs, largest error of an unsaturated LLR %.3f" % (chk.checked, chk.max_error))
    print("largest relative error of an equalized symbol %.2e" % chk.max_x_error)
    if chk.errors:
        print("CHECK FAILED: %d mismatches" % chk.errors)
        sys.exit(1)
    print("CHECK PASSED")


def rebuild(builddir, seed, spec_fn):
    """Regenerate the jobs in memory with the same seed, without touching the vector files."""
    scratch = pathlib.Path(builddir) / "model"
    scratch.mkdir(exist_ok=True)
    return write_case(scratch, seed, spec_fn(np.random.default_rng(seed + 1000)))
