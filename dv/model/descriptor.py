import struct

import numpy as np

DESC_BYTES = 128

# Host half, byte offsets inside a descriptor
DESC_FIELDS = {
    "llr_addr": (0x00, "Q"), "cir_addr": (0x08, "Q"), "stats_addr": (0x10, "Q"),
    "snap_addr": (0x18, "Q"), "scratch_addr": (0x20, "Q"),
    "llr_size": (0x28, "I"), "cir_size": (0x2C, "I"), "stats_size": (0x30, "I"),
    "snap_size": (0x34, "I"), "scratch_size": (0x38, "I"),
}

# Completion half, written back by the block as one burst
CPL_FIELDS = {
    "flags": (0x40, "B"),        # status in bits 3:0, overflow bits 7:4
    "chan_mask": (0x41, "B"),
    "blocks": (0x42, "H"),
    "snap_bytes": (0x44, "I"),
    "ratio": (0x48, "Q"),        # 1 + a, unsigned 4.32 in bits 35:0
    "t_pre": (0x50, "Q"),        # frame index with 8 fractional bits
    "t_post": (0x58, "Q"),
    "llr_count": (0x60, "I"),
    "llr_bytes": (0x64, "I"),
    "cir_bytes": (0x68, "I"),
    "stats_bytes": (0x6C, "I"),
    "post_cycle": (0x70, "Q"),
    "done_cycle": (0x78, "Q"),
}

CIR_ENTRY_BYTES = 16


def pack_descriptor(**fields):
    raw = bytearray(DESC_BYTES)
    for name, value in fields.items():
        offset, fmt = DESC_FIELDS[name]
        struct.pack_into("<" + fmt, raw, offset, value)
    return bytes(raw)


def unpack_completion(raw):
    cpl = {name: struct.unpack_from("<" + fmt, raw, offset)[0] for name, (offset, fmt) in CPL_FIELDS.items()}
    cpl["status"] = cpl["flags"] & 0xF
    cpl["ratio"] &= (1 << 36) - 1
    return cpl


def unpack_cir(raw, count):
    """Entries of channel, delay (atom index, 1/O samples), float gain and last flag."""
    entries = []
    for i in range(min(count, len(raw) // CIR_ENTRY_BYTES)):
        re_part, im_part, delay, channel, flags = struct.unpack_from("<ffHBB", raw, i * CIR_ENTRY_BYTES)
        entries.append((channel & 7, delay & 0x3FFF, complex(re_part, im_part), bool(flags & 1)))
    return entries


def read_dump(path):
    """Bytes of a memory dump written by the testbench, one 128-bit word a line."""
    data = bytearray()
    with open(path) as src:
        for line in src:
            line = line.strip()
            if line:
                data += int(line, 16).to_bytes(16, "little")
    return bytes(data)


def llr_bytes_to_int(raw, count):
    return np.frombuffer(raw[:count], dtype=np.int8).astype(int)
