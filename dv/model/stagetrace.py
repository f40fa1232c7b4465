#!/usr/bin/env python3
"""Front end of the device against the model, stage by stage, on one packet of a shared-bench run.

The bench built with STAGE_TRACE writes the ring to ring.hex, and every run keeps the scratch
area and the completion. The script runs the reference receiver on the run's ADC samples and
compares:

- the DDC baseband: the ring against the model's baseband,
- the resampled block: scratch against the model's resampler on the device's ring and job times,
  and against the model's own block,
- Y and the pilots: scratch against the model's CFO rotation and FFT,

each as an error share of the signal after the best complex gain. When the capture start is not
pinned, the model's DDC runs again from the ADC frame that puts it on the ring's grid. Hybrid runs
of the model, with one input taken from the device, give each stage's share of the pilot
difference. The pilot difference is also given as a share of P sigma^2, and the OMP is run on the
pilots of every variant. Only the last two blocks are still in scratch. run_tests.py runs every
seed of a test in one folder, so the folder holds the last seed. For a stream longer than the
ring, frames that were written after the job are read as they are now.

    python3 dv/run_tests.py -D STAGE_TRACE cp_modes
    python3 dv/model/stagetrace.py build/tests/cp_modes
"""
import argparse
import sys
from pathlib import Path

import numpy as np

import benchtest
import descriptor
import receiver
from transmitter import qpsk_pilot

FRAME_BYTES = 32


def samples(raw):
    """Complex 16-bit words, I in the low half, at full scale 1.0."""
    v = np.frombuffer(raw, dtype="<i2").astype(float) / 2 ** 15
    return v[0::2] + 1j * v[1::2]


def round256(value):
    return -(-value // 256) * 256


def error(a, b):
    """|g a - b|^2 / |b|^2 with the best complex g."""
    g = np.vdot(a, b) / np.vdot(a, a)
    return float(np.sum(np.abs(g * a - b) ** 2) / np.sum(np.abs(b) ** 2)), g


def db(value):
    return 10 * np.log10(value) if value > 0 else -np.inf


class Scratch:
    """Arrays of the scratch layout of the interface specification."""

    def __init__(self, raw, mode):
        self.raw = raw
        self.mode = mode
        self.s_rs = round256(4 * (mode.n + mode.lg))
        self.s_y = round256(4 * mode.n)
        self.s_p = round256(4 * mode.pilot_count)

    def array(self, base, stride, slot, ch, count):
        offset = base + stride * (8 * slot + ch)
        return samples(self.raw[offset:offset + 4 * count])

    def resampled(self, slot, ch):
        return self.array(512, self.s_rs, slot, ch, self.mode.n + self.mode.lg)

    def info(self, slot, ch):
        """y_exp and the CFO offset in 1/256 subcarrier of eu_cfo's info word."""
        word = int.from_bytes(self.raw[256 * slot + 16 * ch:256 * slot + 16 * ch + 16], "little")
        y_exp = (word & 0xFF) - ((word & 0x80) << 1)
        offset = (word >> 64) & 0xFFFF
        return y_exp, offset - ((offset & 0x8000) << 1)

    def spectrum(self, slot, ch):
        """Y in the model's units: the FFT of samples at full scale 1.0."""
        y_exp, _ = self.info(slot, ch)
        return self.array(512 + 16 * self.s_rs, self.s_y, slot, ch, self.mode.n) * 2.0 ** y_exp

    def pilots(self, slot, ch):
        y_exp, _ = self.info(slot, ch)
        base = 512 + 16 * (self.s_rs + self.s_y)
        return self.array(base, self.s_p, slot, ch, self.mode.pilot_count) * 2.0 ** y_exp


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("folder", help="run folder with ring.hex, scratch and completion dumps")
    parser.add_argument("--packet", type=int, default=0, help="packet and descriptor slot")
    args = parser.parse_args()
    out = Path(args.folder)
    setup = benchtest.load(out)
    problems = benchtest.reference(out, setup)
    if problems:
        print("scenario: " + "; ".join(problems))
    if setup.modes:
        print("one mode per test only")
        return 1
    mode, bb = setup.mode, setup.bb
    res = setup.results[args.packet]
    if res.status != "ok":
        print(f"the model's packet {args.packet} is {res.status}")
        return 1
    channels = [c for c in range(8) if (res.chan_mask >> c) & 1]
    cpl = descriptor.unpack_completion(descriptor.read_dump(out / f"desc_{args.packet}.hex"))
    scratch = Scratch(descriptor.read_dump(out / f"scratch_{args.packet}.hex"), mode)
    ring = samples(descriptor.read_dump(out / "ring.hex")).reshape(-1, 8)

    # DECIMATION GRID
    # Without a pinned capture start the ring lies k ADC frames off the model's grid. The model's
    # DDC then runs again on the ADC frames from k, whose output j lies at model time
    # j + k / 2R, and ring frame f is its output f - whole.
    t_pre = (cpl["t_pre"] & ((1 << 56) - 1)) / 256
    scale = cpl["ratio"] / 2 ** 32 - 1
    per_sample = 2 * max(mode.cic_ratio, 1)
    low = max(int(res.job_t_pre) - mode.rs_taps, 0)
    high = min(int(np.ceil(res.t_post)) + mode.post_len + mode.rs_taps, len(bb))
    index = np.arange(low, high)
    best = None
    for k in range(per_sample):
        base = bb if k == 0 else receiver.ddc(mode, setup.scene.adc[k:])
        guess = int(round(t_pre - res.job_t_pre + k / per_sample))
        for whole in (guess - 1, guess, guess + 1):
            e = error(ring[(index + whole) % len(ring), channels[0]], base[index, channels[0]])[0]
            if best is None or e < best[0]:
                best = (e, k, whole, base)
        if k == 0 and best[0] < 1e-3:
            break
    _, k, whole, base = best
    shift = k / per_sample
    if k:
        print(f"capture not on the model's grid: ring frame f is the model's DDC of the ADC frames "
              f"from {k} at index f - {whole}, model time f - {whole} + {shift:.4f}")

    # JOB TIMES, on the grid of base
    t_own = res.job_t_pre - shift
    t_model = t_pre - whole
    t_round = np.round((t_own + whole) * 256) / 256 - whole
    print(f"job t_pre: device {t_model:.6f} (+{whole} frames), model {t_own:.6f}, "
          f"difference {t_model - t_own:+.6f} frames; model rounded to 1/256 {t_round:.6f}")
    print(f"scale: device {scale:+.9f}, model {res.scale:+.9f}, "
          f"difference {scale - res.scale:+.2e}")

    frames = np.arange(len(base)) + whole
    dev_bb = ring[frames % len(ring)][:, channels]
    model_bb = base[:, channels]

    # STAGE 1: DDC
    power = np.mean(np.abs(model_bb[low:high]) ** 2)
    print(f"DDC, frames {low} to {high}, model signal power {power:.3e} of full scale "
          f"({db(power):.1f} dBFS):")
    for lag in (-1, 1):
        worst = min(error(ring[(index + whole + lag) % len(ring), c], base[index, c])[0]
                    for c in channels)
        print(f"  ring shifted by {lag:+d} frame: error at least {worst:.2e} of the signal")
    for i, c in enumerate(channels):
        e, g = error(dev_bb[low:high, i], model_bb[low:high, i])
        print(f"  channel {c}: error {e:.2e} ({db(e):.1f} dB), gain {abs(g):.6f}, "
              f"phase {np.angle(g):+.5f} rad")

    # STAGE 2: RESAMPLER, on the model's and the device's baseband and times
    jobs = {
        "model": receiver.resample_job(mode, model_bb, t_own, res.scale),
        "model, t_pre rounded to 1/256": receiver.resample_job(mode, model_bb, t_round, res.scale),
        "model, device times": receiver.resample_job(mode, model_bb, t_model, scale),
        "device ring, model times": receiver.resample_job(mode, dev_bb, t_own, res.scale),
        "device ring, device times": receiver.resample_job(mode, dev_bb, t_model, scale),
    }
    span = mode.n + mode.lg
    blocks = list(range(max(mode.nblk - 2, 0), mode.nblk))
    slots = {}
    for blk in blocks:
        model_blk = jobs["model"][blk * span:(blk + 1) * span]
        fits = [np.mean([error(scratch.resampled(s, c), model_blk[:, i])[0]
                         for i, c in enumerate(channels)]) for s in (0, 1)]
        if min(fits) < 1e-2:
            slots[blk] = int(np.argmin(fits))
    if not slots:
        print("no block of the packet in scratch")
        return 1
    dev_rs = {b: np.array([scratch.resampled(s, c) for c in channels]).T for b, s in slots.items()}
    print("resampled blocks " + ", ".join(f"{b} (slot {s})" for b, s in slots.items())
          + ", error share of the signal, mean and largest over channel blocks:")

    def block(name, blk):
        return dev_rs[blk] if name == "device" else jobs[name][blk * span:(blk + 1) * span]

    for a, b in (("device", "device ring, device times"), ("device", "model"),
                 ("model, device times", "model"), ("model, t_pre rounded to 1/256", "model"),
                 ("device ring, model times", "model"),
                 ("device", "model, t_pre rounded to 1/256")):
        errs = [error(block(a, blk)[:, i], block(b, blk)[:, i])[0]
                for blk in slots for i in range(len(channels))]
        print(f"  {a} against {b}: {np.mean(errs):.2e} ({db(np.mean(errs)):.1f} dB), "
              f"largest {np.max(errs):.2e}")

    # STAGE 3: CFO ROTATION, FFT AND PILOTS
    pilot_bins, null_bins = mode.pilot_bins(), mode.null_bins()
    pilot_ref = qpsk_pilot(mode.pilot_symbols())
    count = mode.pilot_count
    variants = {}
    for blk, slot in slots.items():
        offset = scratch.info(slot, channels[0])[1] / 256
        own = res.cfo[blk]
        print(f"block {blk}: CFO offset device {offset * 256:.0f}/256, model {own * 256:.0f}/256")
        rows = {
            "model, device offset": receiver.demodulate(mode, block("model", blk), offset),
            "model, t_pre rounded to 1/256": receiver.demodulate(
                mode, block("model, t_pre rounded to 1/256", blk), own),
            "model, device times": receiver.demodulate(
                mode, block("model, device times", blk), own),
            "device ring, model times": receiver.demodulate(
                mode, block("device ring, model times", blk), own),
            "device ring, device times and offset": receiver.demodulate(
                mode, block("device ring, device times", blk), offset),
            "device resampled block, device offset": receiver.demodulate(mode, dev_rs[blk], offset),
            "device Y": np.array([scratch.spectrum(slot, c) for c in channels]).T,
        }
        for name, y in rows.items():
            variants.setdefault(name, {})[blk] = y
        own_fft = rows["device resampled block, device offset"]
        fft_errs = [error(rows["device Y"][:, i], own_fft[:, i])[0] for i in range(len(channels))]
        writer = [error(scratch.pilots(slot, c), rows["device Y"][pilot_bins, i] / pilot_ref)[0]
                  for i, c in enumerate(channels)]
        print(f"  device Y against the model's rotation and FFT of the device's block: "
              f"{np.mean(fft_errs):.2e} ({db(np.mean(fft_errs)):.1f} dB); "
              f"pilot array against Y / s "
              f"{np.mean(writer):.1e}")
    print("against the model's Y: error share of the signal over all bins, pilot difference as "
          "share of P sigma^2 (mean, range), null energy change (mean, sd):")
    for name, by_block in variants.items():
        shares, errs, nulls = [], [], []
        for blk, y in by_block.items():
            for i in range(len(channels)):
                want = res.y[blk][:, i]
                noise = res.noise[blk][i]
                e, g = error(y[:, i], want)
                errs.append(e)
                got = g * y[pilot_bins, i] / pilot_ref
                diff = got - want[pilot_bins] / pilot_ref
                shares.append(np.sum(np.abs(diff) ** 2) / (count * noise))
                nulls.append(np.mean(np.abs(g * y[null_bins, i]) ** 2) / noise - 1)
        shares = np.array(shares) * 100
        print(f"  {name:38s} {np.mean(errs):.2e} ({db(np.mean(errs)):5.1f} dB), pilots "
              f"{shares.mean():.4f}% ({shares.min():.4f} to {shares.max():.4f}%), nulls "
              f"{np.mean(nulls) * 100:+.3f}% sd {np.std(nulls) * 100:.3f}%")

    # OMP ON EVERY VARIANT, with the variant's own null energy
    print("OMP where a variant's atoms differ from the model's: atoms, "
          "E/T after each atom from the third")
    for blk in slots:
        for i, c in enumerate(channels):
            found = {}
            for name, y in [("model", res.y[blk])] + [(n, v[blk]) for n, v in variants.items()]:
                noise = np.mean(np.abs(y[null_bins, i]) ** 2)
                delays, _, energy = receiver.omp(mode, y[pilot_bins, i] / pilot_ref, noise)
                ratio = np.array(energy) / (mode.omp_eta * count * noise)
                found[name] = ([int(round(d * mode.omp_o)) for d in delays], ratio)
            if len({tuple(v[0]) for v in found.values()}) > 1:
                print(f"  block {blk} channel {c}:")
                for name, (atoms, ratio) in found.items():
                    print(f"    {name:38s} {atoms} " + " ".join(f"{r:.4f}" for r in ratio[3:]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
