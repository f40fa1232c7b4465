import json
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

    def fail(self, text):
        self.failures.append(text)
        print("FAIL " + text)

    def check_packet(self, index, desc_slot, status_ok=True, chan_mask=None):
        mode = self.mode
        if "modes" in self.meta:
            mode = toptest.mode_from_params(self.meta["modes"][index])
        info = self.meta["packets"][index]
        raw = descriptor.read_dump(self.build / f"desc_{desc_slot}.hex")
        cpl = descriptor.unpack_completion(raw)
        tag = f"packet {index}"

        if status_ok and cpl["status"] != 0:
            self.fail(f"{tag}: completion status {cpl['status']}, expected OK")
            return
        if cpl["flags"] >> 4:
            self.fail(f"{tag}: output overflow bits {cpl['flags'] >> 4:04b} in the completion")
        if chan_mask is not None and cpl["chan_mask"] != chan_mask:
            self.fail(f"{tag}: channel mask {cpl['chan_mask']:02x}, expected {chan_mask:02x}")
        if cpl["blocks"] != mode.nblk:
            self.fail(f"{tag}: {cpl['blocks']} blocks processed, expected {mode.nblk}")

        # Doppler scale
        scale = cpl["ratio"] / 2 ** 32 - 1
        to_model = scale - info["scale"]
        to_plant = scale - info["plant_scale"]
        self.rows.append((tag, "scale", f"{scale:+.6f}", f"model {info['scale']:+.6f} plant {info['plant_scale']:+.6f}"))
        if abs(to_model) > SCALE_TO_MODEL:
            self.fail(f"{tag}: scale {scale:+.6f} is {to_model:+.2e} from the model")
        if abs(to_plant) > SCALE_TO_PLANT:
            self.fail(f"{tag}: scale {scale:+.6f} is {to_plant:+.2e} from the plant")

        # LLRs
        ref = self.expected[f"llr_{index}"]
        if cpl["llr_bytes"] != len(ref):
            self.fail(f"{tag}: {cpl['llr_bytes']} LLR bytes written, expected {len(ref)}")
        got = descriptor.llr_bytes_to_int(descriptor.read_dump(self.build / f"llr_{desc_slot}.hex"), len(ref))
        strong = np.abs(ref) >= SIGN_MAGNITUDE
        agree = float(np.mean(np.sign(got[strong]) == np.sign(ref[strong]))) if strong.any() else 0.0
        mad = float(np.mean(np.abs(got - ref)))
        self.rows.append((tag, "LLR", f"sign {agree:.4f} on {int(strong.sum())}", f"mean |diff| {mad:.2f} LSB"))
        if not strong.any():
            self.fail(f"{tag}: no reference LLR reaches {SIGN_MAGNITUDE}, the sign check cannot run")
        if agree < SIGN_AGREEMENT:
            self.fail(f"{tag}: LLR sign agreement {agree:.4f} below {SIGN_AGREEMENT}")
        if mad > MEAN_ABS_LIMIT:
            self.fail(f"{tag}: mean LLR difference {mad:.2f} above {MEAN_ABS_LIMIT}")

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
            self.fail(f"{tag}: OMP response within {OMP_MARGIN_DB} dB in {fraction:.3f} of blocks")

        # latency against the packet's own air time at 333 MHz
        air = info.get("packet_fb", self.meta["packet_fb"]) / self.meta["fb"] * self.meta["core_hz"]
        cycles = cpl["done_cycle"] - cpl["post_cycle"]
        self.rows.append((tag, "latency", f"{cycles} cycles", f"air time {air:.0f} cycles"))
        if not 0 < cycles <= air:
            self.fail(f"{tag}: {cycles} cycles from postamble to completion, air time {air:.0f}")

    def check_status(self, desc_slot, status, tag):
        cpl = descriptor.unpack_completion(descriptor.read_dump(self.build / f"desc_{desc_slot}.hex"))
        self.rows.append((tag, "status", str(cpl["status"]), f"expected {status}"))
        if cpl["status"] != status:
            self.fail(f"{tag}: completion status {cpl['status']}, expected {status}")

    def verdict(self):
        for row in self.rows:
            print("  ".join(str(x) for x in row))
        print(f"{len(self.failures)} check failures")
        return 1 if self.failures else 0


def write_model_dumps(setup, out, post_cycle=1000, done_cycle=500_000, flip_every=0):
    """Memory dumps as a device that matched the model would leave them, to test the checks."""
    import struct

    def dump(name, raw):
        raw = bytes(raw) + bytes(-len(raw) % 16)
        with open(Path(out) / name, "w") as target:
            for i in range(0, len(raw), 16):
                target.write(f"{int.from_bytes(raw[i:i + 16], 'little'):032x}\n")

    for i, result in enumerate(setup.results):
        if result.status != "ok":
            continue
        mode = setup.modes[i] if setup.modes else setup.mode
        record = bytearray(descriptor.DESC_BYTES)
        fields = dict(flags=0, chan_mask=result.chan_mask, blocks=mode.nblk,
                      ratio=int(round((1 + result.scale) * 2 ** 32)), llr_count=len(result.llr),
                      llr_bytes=len(result.llr), post_cycle=post_cycle, done_cycle=done_cycle)
        for name, value in fields.items():
            offset, fmt = descriptor.CPL_FIELDS[name]
            struct.pack_into("<" + fmt, record, offset, value)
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
        struct.pack_into("<I", record, descriptor.CPL_FIELDS["cir_bytes"][0], len(cir))
        dump(f"desc_{i}.hex", record)
        dump(f"cir_{i}.hex", cir)
