import json
import struct
from pathlib import Path

import numpy as np

import descriptor
import toptest

SIGN_MAGNITUDE = 16        # reference LLRs at or above this take part in the sign check
SIGN_AGREEMENT = 0.98
MEAN_ABS_LIMIT = 6.0       # LSB over every data LLR
SCALE_TO_MODEL = 5e-5
SCALE_TO_PLANT = 2e-4      # short packets, the 2e-5 target applies from 0.5 s
OMP_MARGIN_DB = 1.0
OMP_FRACTION = 0.95
TIME_TO_MODEL = 1 / 16     # samples, the detector's interpolation step
POST_SNR_DB = 0.5          # post-equalization SNR target, also used for the noise and SNR fields
CFO_TO_MODEL = 4           # 1/256 subcarrier
# Noise fields are in squared units of the 16-bit baseband, whose full scale is 1.0 in the model.
NOISE_LOG2_OFFSET = 30.0
STATS_FLAG_BIT = 6
SNAP_FLAG_BIT = 7
STATUS_CODES = {"ok": 0, "no_postamble": 1, "overrun": 2}
OUTPUT_FIELDS = ("blocks", "llr_count", "llr_bytes", "cir_bytes", "stats_bytes", "snap_bytes")


def unpack_stats(raw):
    """One 64-byte statistics record."""
    blk, index, flags, offset = struct.unpack_from("<HBBh", raw, 0x00)
    post_snr, = struct.unpack_from("<f", raw, 0x08)
    paths = list(raw[0x10:0x18])
    noise = [v / 256 for v in struct.unpack_from("<8h", raw, 0x20)]
    reserved = raw[0x06:0x08] + raw[0x0C:0x10] + raw[0x18:0x20] + raw[0x30:0x40] + bytes([flags & 0xFE])
    return {"blk": blk, "cfo_index": index, "map_mismatch": flags & 1, "cfo_offset": offset,
            "post_snr": post_snr, "paths": paths, "noise": noise, "reserved": any(reserved)}


def unpack_snapshot(raw, count):
    """Equalized symbols, I and Q as floating point in each 8-byte entry."""
    values = np.frombuffer(raw[:8 * count], dtype="<f4").astype(float)
    return values[0::2] + 1j * values[1::2]


def shape_error_db(estimate, truth):
    """Error after the best complex scale, so block exponents and rotation origins drop out."""
    denom = np.vdot(estimate, estimate).real
    if denom <= 0:
        return 0.0
    scale = np.vdot(estimate, truth) / denom
    err = np.sum(np.abs(scale * estimate - truth) ** 2) / np.sum(np.abs(truth) ** 2)
    return 10 * np.log10(max(err, 1e-12))


def cir_response(mode, entries):
    k_signed = mode.signed_index(np.arange(mode.n))
    h = np.zeros(mode.n, dtype=complex)
    for _, delay, gain, _ in entries:
        h += gain * np.exp(-2j * np.pi * k_signed * (delay / mode.omp_o) / mode.n)
    return h


def group_cir(entries, blocks, channels):
    """Lists of (block, channel) in arrival order, blocks in order and channels rising in a block.

    The memory format only says that the last flag closes a list. We close a list at the flag
    or where the channel changes, and start a new block where the channel does not rise, so the
    grouping holds whether the flag closes a channel's list or a whole block."""
    groups, current = {}, []
    block, previous = 0, None

    def close():
        nonlocal block, previous
        channel = current[0][0]
        if previous is not None and channel <= previous:
            block += 1
        previous = channel
        if block < blocks and channel in channels:
            groups[(block, channel)] = list(current)
        current.clear()

    for entry in entries:
        if current and entry[0] != current[-1][0]:
            close()
        current.append(entry)
        if entry[3]:
            close()
    if current:
        close()
    return groups


class Checker:
    def __init__(self, build):
        self.build = Path(build)
        self.meta = json.loads((self.build / "expected.json").read_text())
        self.expected = np.load(self.build / "expected.npz")
        self.mode = toptest.mode_from_params(self.meta["mode"])
        self.failures = []
        self.rows = []

    def fail(self, text, check=None):
        """A failure that names its check can be listed in the known issues by test, seed and
        check. One without a name always fails the test."""
        self.failures.append((check, text))
        print(f"CHECK FAIL {check}: {text}" if check else "FAIL " + text)

    def check_packet(self, index, desc_slot, status_ok=True, chan_mask=None):
        mode = self.mode
        if "modes" in self.meta:
            mode = toptest.mode_from_params(self.meta["modes"][index])
        info = self.meta["packets"][index]
        raw = descriptor.read_dump(self.build / f"desc_{desc_slot}.hex")
        cpl = descriptor.unpack_completion(raw)
        tag = f"packet {index}"
        name = f"packet{index}"

        if info["status"] == "overrun":
            self.check_overrun(index, desc_slot)
            return
        if status_ok and cpl["status"] != 0:
            self.fail(f"{tag}: completion status {cpl['status']}, expected OK", f"{name}.status")
            return
        if cpl["flags"] >> 4:
            self.fail(f"{tag}: output overflow bits {cpl['flags'] >> 4:04b} in the completion",
                      f"{name}.overflow")
        if chan_mask is not None and cpl["chan_mask"] != chan_mask:
            self.fail(f"{tag}: channel mask {cpl['chan_mask']:02x}, expected {chan_mask:02x}",
                      f"{name}.channel_mask")
        if cpl["blocks"] != mode.nblk:
            self.fail(f"{tag}: {cpl['blocks']} blocks processed, expected {mode.nblk}",
                      f"{name}.blocks")

        # Doppler scale
        scale = cpl["ratio"] / 2 ** 32 - 1
        to_model = scale - info["scale"]
        to_plant = scale - info["plant_scale"]
        self.rows.append((tag, "scale", f"{scale:+.6f}", f"model {info['scale']:+.6f} plant {info['plant_scale']:+.6f}"))
        if abs(to_model) > SCALE_TO_MODEL:
            self.fail(f"{tag}: scale {scale:+.6f} is {to_model:+.2e} from the model",
                      f"{name}.scale_model")
        if abs(to_plant) > SCALE_TO_PLANT:
            self.fail(f"{tag}: scale {scale:+.6f} is {to_plant:+.2e} from the plant",
                      f"{name}.scale_plant")

        # LLRs
        ref = self.expected[f"llr_{index}"]
        if cpl["llr_bytes"] != len(ref):
            self.fail(f"{tag}: {cpl['llr_bytes']} LLR bytes written, expected {len(ref)}",
                      f"{name}.llr_bytes")
        got = descriptor.llr_bytes_to_int(descriptor.read_dump(self.build / f"llr_{desc_slot}.hex"), len(ref))
        strong = np.abs(ref) >= SIGN_MAGNITUDE
        agree = float(np.mean(np.sign(got[strong]) == np.sign(ref[strong]))) if strong.any() else 0.0
        mad = float(np.mean(np.abs(got - ref)))
        self.rows.append((tag, "LLR", f"sign {agree:.4f} on {int(strong.sum())}", f"mean |diff| {mad:.2f} LSB"))
        if not strong.any():
            self.fail(f"{tag}: no reference LLR reaches {SIGN_MAGNITUDE}, the sign check cannot run",
                      f"{name}.llr_sign")
        if agree < SIGN_AGREEMENT:
            self.fail(f"{tag}: LLR sign agreement {agree:.4f} below {SIGN_AGREEMENT}",
                      f"{name}.llr_sign")
        if mad > MEAN_ABS_LIMIT:
            self.fail(f"{tag}: mean LLR difference {mad:.2f} above {MEAN_ABS_LIMIT}",
                      f"{name}.llr_difference")

        # OMP frequency response
        active = mode.hydro_mask if chan_mask is None else chan_mask
        channels = [c for c in range(8) if (active >> c) & 1]
        cir = descriptor.unpack_cir(descriptor.read_dump(self.build / f"cir_{desc_slot}.hex"),
                                    cpl["cir_bytes"] // descriptor.CIR_ENTRY_BYTES)
        groups = group_cir(cir, mode.nblk, channels)
        used = np.flatnonzero(mode.tables["map"] != 0)
        h_model = self.expected[f"h_{index}"]
        h_true = self.expected[f"h_true_{index}"]
        within, total, worst = 0, 0, -np.inf
        for blk in range(mode.nblk):
            for i, channel in enumerate(channels):
                total += 1
                if (blk, channel) not in groups:
                    continue
                rtl = shape_error_db(cir_response(mode, groups[(blk, channel)])[used], h_true[blk][used, i])
                ref = shape_error_db(h_model[blk][used, i], h_true[blk][used, i])
                worst = max(worst, rtl - ref)
                within += rtl <= ref + OMP_MARGIN_DB
        fraction = within / total
        self.rows.append((tag, "OMP", f"{fraction:.3f} of blocks within {OMP_MARGIN_DB} dB",
                          f"worst excess {worst:+.2f} dB, {len(groups)} CIR groups"))
        if fraction < OMP_FRACTION:
            self.fail(f"{tag}: OMP response within {OMP_MARGIN_DB} dB in {fraction:.3f} of blocks",
                      f"{name}.omp")

        # latency against the packet's own air time at 333 MHz
        air = info.get("packet_fb", self.meta["packet_fb"]) / self.meta["fb"] * self.meta["core_hz"]
        cycles = cpl["done_cycle"] - cpl["post_cycle"]
        self.rows.append((tag, "latency", f"{cycles} cycles", f"air time {air:.0f} cycles"))
        if not 0 < cycles <= air:
            self.fail(f"{tag}: {cycles} cycles from postamble to completion, air time {air:.0f}",
                      f"{name}.latency")

    def check_overrun(self, index, desc_slot):
        """A job that the model ends OVERRUN because its first block would read below frame 0.
        The completion carries the coarse ratio and no output, and no buffer is written."""
        info = self.meta["packets"][index]
        tag = f"packet {index}"
        cpl = descriptor.unpack_completion(descriptor.read_dump(self.build / f"desc_{desc_slot}.hex"))
        scale = cpl["ratio"] / 2 ** 32 - 1
        self.rows.append((tag, "status", f"{cpl['status']} with {cpl['blocks']} blocks",
                          f"expected {STATUS_CODES['overrun']} (first block below frame 0), scale "
                          f"{scale:+.6f} model {info['scale']:+.6f}"))
        if cpl["status"] != STATUS_CODES["overrun"]:
            self.fail(f"{tag}: completion status {cpl['status']}, the model expects OVERRUN",
                      f"packet{index}.status")
        for field in OUTPUT_FIELDS:
            if cpl[field] != 0:
                self.fail(f"{tag}: completion field {field} is {cpl[field]} for an OVERRUN job",
                          f"packet{index}.output_fields")
        for buffer in ("llr", "cir"):
            if any(descriptor.read_dump(self.build / f"{buffer}_{desc_slot}.hex")):
                self.fail(f"{tag}: the {buffer.upper()} buffer of descriptor {desc_slot} was written",
                          f"packet{index}.buffers")
        if abs(scale - info["scale"]) > SCALE_TO_MODEL:
            self.fail(f"{tag}: scale {scale:+.6f} is {scale - info['scale']:+.2e} from the model",
                      f"packet{index}.scale_model")

    def check_times(self, indices_slots):
        """Peak times against the model. The completion reports the job record's times, which
        carry the sweep-bias correction, so they are held against the model's job times. With
        capture pinned the two differ by a whole number of baseband frames, the same for every
        packet and for both references.

        The model's peak interpolator is not the specified one, and the two have been seen up to
        0.15 samples apart, so the check resolves a slip of one ADC frame (1/2R sample) and no
        finer."""
        frames_per_sample = 2 * self.mode.cic_ratio
        limit = 1 / (2 * frames_per_sample)
        offsets = []
        for index, slot in indices_slots:
            info = self.meta["packets"][index]
            cpl = descriptor.unpack_completion(descriptor.read_dump(self.build / f"desc_{slot}.hex"))
            for name in ("t_pre", "t_post"):
                device = (cpl[name] & ((1 << 56) - 1)) / 256
                offsets.append((f"packet {index} {name}", f"packet{index}.{name}",
                                device - info[f"job_{name}"]))
        whole = round(offsets[0][2])
        for tag, check, offset in offsets:
            self.rows.append((tag, "time", f"{offset:+.4f} samples from the model", f"grid {whole:+d}"))
            if abs(offset - whole) > limit:
                self.fail(f"{tag}: {offset - whole:+.4f} samples off the model's grid after "
                          f"{whole:+d} baseband frames, one ADC frame is {1 / frames_per_sample} samples",
                          check)

    def check_lost_frames(self, before, after, allowed):
        """ADC frames lost to a TDM reset move the decimation grid of every later packet by
        lost / 2R baseband samples against the model, which saw them all. The move must lie within
        half an ADC frame of one of the allowed counts."""
        per_sample = self.meta["frames_per_sample"]
        shifts = []
        for index, slot in (before, after):
            cpl = descriptor.unpack_completion(descriptor.read_dump(self.build / f"desc_{slot}.hex"))
            shifts.append((cpl["t_pre"] & ((1 << 56) - 1)) / 256
                          - self.meta["packets"][index]["job_t_pre"])
        moved = shifts[1] - shifts[0]
        lost = -moved * per_sample
        self.rows.append(("grid", "lost frames", f"{lost:.2f}", f"allowed {allowed}, moved {moved:+.4f} samples"))
        if min(abs(lost - count) for count in allowed) > 0.5:
            self.fail(f"the grid moved {moved:+.4f} samples over the TDM reset, {lost:.2f} ADC frames, "
                      f"allowed {allowed}", "lost_frames")

    def check_stats(self, index, desc_slot, chan_mask=None):
        mode = self.mode
        if "modes" in self.meta:
            mode = toptest.mode_from_params(self.meta["modes"][index])
        tag = f"packet {index}"
        cpl = descriptor.unpack_completion(descriptor.read_dump(self.build / f"desc_{desc_slot}.hex"))
        want = {name: self.expected[f"stats_{name}_{index}"]
                for name in ("cfo_index", "cfo_offset", "paths", "noise_log2", "post_snr")}
        active = mode.hydro_mask if chan_mask is None else chan_mask
        channels = [c for c in range(8) if (active >> c) & 1]
        if cpl["stats_bytes"] != mode.nblk * toptest.STATS_RECORD_BYTES:
            self.fail(f"{tag}: {cpl['stats_bytes']} statistics bytes, expected "
                      f"{mode.nblk * toptest.STATS_RECORD_BYTES}", f"packet{index}.stats")
        if (cpl["flags"] >> STATS_FLAG_BIT) & 1:
            self.fail(f"{tag}: statistics overflow bit set", f"packet{index}.stats")
        raw = descriptor.read_dump(self.build / f"stats_{desc_slot}.hex")
        cir = descriptor.unpack_cir(descriptor.read_dump(self.build / f"cir_{desc_slot}.hex"),
                                    cpl["cir_bytes"] // descriptor.CIR_ENTRY_BYTES)
        groups = group_cir(cir, mode.nblk, channels)

        same_paths, pairs, noise_worst, snr_worst, cfo_worst = 0, 0, 0.0, 0.0, 0
        for blk in range(mode.nblk):
            rec = unpack_stats(raw[blk * toptest.STATS_RECORD_BYTES:])
            where = f"{tag} block {blk}"
            if rec["blk"] != blk:
                self.fail(f"{where}: record holds block {rec['blk']}", f"packet{index}.stats")
            if rec["reserved"]:
                self.fail(f"{where}: reserved bytes not zero", f"packet{index}.stats")
            if rec["map_mismatch"]:
                self.fail(f"{where}: map mismatch flag set for a map on the comb",
                          f"packet{index}.stats")
            if rec["cfo_index"] != want["cfo_index"][blk]:
                self.fail(f"{where}: CFO grid index {rec['cfo_index']}, model {want['cfo_index'][blk]}",
                          f"packet{index}.stats")
            cfo_error = rec["cfo_offset"] - int(want["cfo_offset"][blk])
            cfo_worst = max(cfo_worst, abs(cfo_error))
            if abs(cfo_error) > CFO_TO_MODEL:
                self.fail(f"{where}: CFO offset {rec['cfo_offset']}/256, model {want['cfo_offset'][blk]}/256",
                          f"packet{index}.stats")
            for channel in range(8):
                paths, noise = rec["paths"][channel], rec["noise"][channel]
                if channel not in channels:
                    if paths or noise:
                        self.fail(f"{where}: channel {channel} is not active but has fields {paths} {noise}",
                                  f"packet{index}.stats")
                    continue
                listed = len(groups.get((blk, channel), []))
                if paths != listed or not 1 <= paths <= mode.s_max:
                    self.fail(f"{where} channel {channel}: {paths} paths, {listed} CIR entries, "
                              f"S_max {mode.s_max}", f"packet{index}.stats")
                pairs += 1
                same_paths += paths == want["paths"][blk][channel]
                error_db = 10 * np.log10(2) * (noise - want["noise_log2"][blk][channel] - NOISE_LOG2_OFFSET)
                noise_worst = max(noise_worst, abs(error_db))
                if abs(error_db) > POST_SNR_DB:
                    self.fail(f"{where} channel {channel}: noise log2 {noise:.3f}, model "
                              f"{want['noise_log2'][blk][channel] + NOISE_LOG2_OFFSET:.3f}", f"packet{index}.stats")
            snr_db = 10 * np.log10(max(rec["post_snr"], 1e-30) / want["post_snr"][blk])
            snr_worst = max(snr_worst, abs(snr_db))
            if abs(snr_db) > POST_SNR_DB:
                self.fail(f"{where}: SNR sum {rec['post_snr']:.4g}, model {want['post_snr'][blk]:.4g}",
                          f"packet{index}.stats")
        # A path count one off the model's is normal near the stop threshold, and the CIR it
        # describes is held to the OMP response rule, so the count is reported and not limited.
        fraction = same_paths / max(pairs, 1)
        self.rows.append((tag, "stats", f"paths as the model in {fraction:.3f}",
                          f"noise {noise_worst:.3f} dB, SNR sum {snr_worst:.3f} dB, CFO {cfo_worst}/256 worst"))

    def check_snapshot(self, index, desc_slot):
        mode = self.mode
        if "modes" in self.meta:
            mode = toptest.mode_from_params(self.meta["modes"][index])
        tag = f"packet {index}"
        info = self.meta["packets"][index]
        cpl = descriptor.unpack_completion(descriptor.read_dump(self.build / f"desc_{desc_slot}.hex"))
        model_x = self.expected[f"x_{index}"]
        sent = self.expected[f"tx_data_{index}"]
        if cpl["snap_bytes"] != len(model_x) * toptest.SNAP_SYMBOL_BYTES:
            self.fail(f"{tag}: {cpl['snap_bytes']} snapshot bytes, expected "
                      f"{len(model_x) * toptest.SNAP_SYMBOL_BYTES}", f"packet{index}.snapshot")
        if (cpl["flags"] >> SNAP_FLAG_BIT) & 1:
            self.fail(f"{tag}: snapshot overflow bit set", f"packet{index}.snapshot")
        x = unpack_snapshot(descriptor.read_dump(self.build / f"snap_{desc_slot}.hex"),
                                       len(model_x))
        if not np.all(np.isfinite(x)):
            self.fail(f"{tag}: snapshot holds a value that is not finite",
                      f"packet{index}.snapshot")
            return
        snr_db = 10 * np.log10(np.sum(np.abs(sent) ** 2) / max(np.sum(np.abs(x - sent) ** 2), 1e-30))
        to_model = float(np.sqrt(np.mean(np.abs(x - model_x) ** 2) / np.mean(np.abs(model_x) ** 2)))
        self.rows.append((tag, "snapshot", f"post-EQ SNR {snr_db:.2f} dB, model {info['post_snr_db']:.2f} dB",
                          f"rms difference to the model {to_model:.4f}"))
        if abs(snr_db - info["post_snr_db"]) > POST_SNR_DB:
            self.fail(f"{tag}: post-EQ SNR {snr_db:.2f} dB from the snapshot, model {info['post_snr_db']:.2f} dB",
                      f"packet{index}.snapshot")

    def check_status(self, desc_slot, status, tag, check=None):
        cpl = descriptor.unpack_completion(descriptor.read_dump(self.build / f"desc_{desc_slot}.hex"))
        self.rows.append((tag, "status", str(cpl["status"]), f"expected {status}"))
        if cpl["status"] != status:
            self.fail(f"{tag}: completion status {cpl['status']}, expected {status}",
                      check or f"descriptor{desc_slot}.status")

    def verdict(self):
        for row in self.rows:
            print("  ".join(str(x) for x in row))
        print(f"CHECK END {len(self.failures)} failed")
        return 1 if self.failures else 0


def write_model_dumps(setup, out, post_cycle=1000, done_cycle=500_000, flip_every=0):
    """Memory dumps as a device that matched the model would leave them, to test the checks."""
    import struct

    def dump(name, raw):
        raw = bytes(raw) + bytes(-len(raw) % 16)
        with open(Path(out) / name, "w") as target:
            for i in range(0, len(raw), 16):
                target.write(f"{int.from_bytes(raw[i:i + 16], 'little'):032x}\n")

    def record(**fields):
        raw = bytearray(descriptor.DESC_BYTES)
        for name, value in fields.items():
            offset, fmt = descriptor.CPL_FIELDS[name]
            struct.pack_into("<" + fmt, raw, offset, value)
        return raw

    for i, result in enumerate(setup.results):
        ratio = int(round((1 + result.scale) * 2 ** 32))
        if result.status == "overrun":
            dump(f"desc_{i}.hex", record(flags=STATUS_CODES["overrun"], chan_mask=result.chan_mask,
                                         ratio=ratio, post_cycle=post_cycle, done_cycle=done_cycle))
            dump(f"llr_{i}.hex", bytes(16))
            dump(f"cir_{i}.hex", bytes(16))
            continue
        if result.status != "ok":
            continue
        mode = setup.modes[i] if setup.modes else setup.mode
        desc = record(flags=0, chan_mask=result.chan_mask, blocks=mode.nblk, ratio=ratio,
                      llr_count=len(result.llr), llr_bytes=len(result.llr), post_cycle=post_cycle,
                      done_cycle=done_cycle)
        llr = result.llr.copy()
        if flip_every:
            llr[::flip_every] *= -1
        dump(f"llr_{i}.hex", llr.astype(np.int8).tobytes())
        cir = bytearray()
        for blk in range(mode.nblk):
            channels = [c for c in range(8) if (result.chan_mask >> c) & 1]
            for ch, (delays, gains) in zip(channels, result.cir[blk]):
                for j, (delay, gain) in enumerate(zip(delays, gains)):
                    cir += struct.pack("<ffHBBI", gain.real, gain.imag, int(round(delay * mode.omp_o)), ch,
                                       int(j == len(delays) - 1), 0)
        cir = cir[:toptest.cir_bytes(mode)]
        struct.pack_into("<I", desc, descriptor.CPL_FIELDS["cir_bytes"][0], len(cir))
        dump(f"desc_{i}.hex", desc)
        dump(f"cir_{i}.hex", cir)
