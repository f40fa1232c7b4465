#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys
import subprocess

ROOT = pathlib.Path(__file__).resolve().parent.parent
PKG = ROOT / "rtl" / "pkg" / "eu_pkg.sv"
C_HEADER = ROOT / "sw" / "eu_uam_rx_regs.h"
SV_INCLUDE = ROOT / "dv" / "tb" / "eu_reg_map.svh"

# The active set is read back at the shadow offset plus this.
ACTIVE_DELTA = 0x200
SHADOW_FIRST = 0x100

# (name, offset, access, reset, fields)
# field: (name, msb, lsb, eu_mode_t field or None, field access or None)
# A field access overrides the register's own: "WO" bits are strobes that read as zero.
REGISTERS = [
    ("ID", 0x000, "RO", 0x45555258, [("VALUE", 31, 0, None, None)]),
    ("VERSION", 0x004, "RO", 0x00010000, [("MINOR", 15, 0, None, None), ("MAJOR", 31, 16, None, None)]),
    ("CTRL", 0x008, "RW", 0x00000000, [
        ("CAPTURE_EN", 0, 0, None, None),
        ("DET_EN", 1, 1, None, None),
        ("ABORT", 8, 8, None, "WO"),
        ("DESC_CLEAR", 9, 9, None, "WO"),
    ]),
    ("STATUS", 0x00C, "RO", 0x00000000, [
        ("COMMIT_PENDING", 0, 0, None, None),
        ("COMMIT_BUSY", 1, 1, None, None),
        ("JOB_ACTIVE", 2, 2, None, None),
        ("DESC_ERROR", 3, 3, None, None),
        ("CLAIMS_HELD", 4, 4, None, None),
        ("BOUNDARY", 5, 5, None, None),
    ]),
    ("COMMIT", 0x010, "WO", 0x00000000, [("GO", 0, 0, None, None)]),
    ("COMMIT_STATUS", 0x014, "RO", 0x00000000, [
        ("RESULT", 2, 0, None, None),
        ("RULE", 12, 8, None, None),
    ]),
    ("IRQ_STATUS", 0x018, "W1C", 0x00000000, "IRQ"),
    ("IRQ_ENABLE", 0x01C, "RW", 0x00000000, "IRQ"),
    ("IRQ_PENDING", 0x020, "RO", 0x00000000, "IRQ"),
    ("HEALTH", 0x024, "RO", 0x00000000, [
        ("DEAD", 7, 0, None, None),
        ("CLIP", 15, 8, None, None),
        ("GAP", 16, 16, None, None),
        ("FRAME_ERR", 17, 17, None, None),
    ]),
    ("CAPTURE_GAPS", 0x028, "RO", 0x00000000, [("COUNT", 31, 0, None, None)]),
    ("COMMIT_PTR_LO", 0x02C, "RO", 0x00000000, [("FRAME", 31, 0, None, None)]),
    ("COMMIT_PTR_HI", 0x030, "RO", 0x00000000, [("FRAME", 15, 0, None, None)]),
    ("JOB_STATUS", 0x034, "RO", 0x00000000, [
        ("TAG", 1, 0, None, None),
        ("STATUS", 7, 4, None, None),
        ("CHAN_MASK", 15, 8, None, None),
    ]),
    ("JOB_RATIO_LO", 0x038, "RO", 0x00000000, [("FRAC", 31, 0, None, None)]),
    ("JOB_RATIO_HI", 0x03C, "RO", 0x00000000, [("INT", 3, 0, None, None)]),
    ("DESC_BASE_LO", 0x040, "RW", 0x00000000, [("ADDR", 31, 0, None, None)]),
    ("DESC_BASE_HI", 0x044, "RW", 0x00000000, [("ADDR", 7, 0, None, None)]),
    ("DESC_COUNT", 0x048, "RW", 0x00000000, [("COUNT", 15, 0, None, None)]),
    ("DESC_HEAD", 0x04C, "RO", 0x00000000, [("INDEX", 15, 0, None, None)]),
    ("DESC_TAIL", 0x050, "RW", 0x00000000, [("INDEX", 15, 0, None, None)]),
    ("REFINE_NO_PEAK", 0x054, "RO", 0x00000000, [("COUNT", 31, 0, None, None)]),
    ("DROP_FRAMES", 0x058, "RO", 0x00000000, [("COUNT", 31, 0, None, None)]),
    ("DROP_PACKETS", 0x05C, "RO", 0x00000000, [("COUNT", 31, 0, None, None)]),
    ("TBL_SEL", 0x060, "RW", 0x00000000, [
        ("TABLE", 2, 0, None, None),
        ("BANK", 4, 4, None, None),
        ("INDEX", 29, 16, None, None),
    ]),
    ("TBL_DATA", 0x064, "WO", 0x00000000, [("DATA", 31, 0, None, None)]),

    # Shadow set, one field per eu_mode_t member
    ("NCO_WORD", 0x100, "RW", 0x40000000, [("WORD", 31, 0, "nco_word", None)]),
    ("CIC", 0x104, "RW", 0x0C000001, [
        ("RATIO", 6, 0, "cic_ratio", None),
        ("SHIFT", 12, 8, "cic_shift", None),
        ("FIR_BANK", 16, 16, "fir_bank", None),
        ("HEALTH_LOG2", 28, 24, "health_log2", None),
    ]),
    ("CLIP_LEVEL", 0x108, "RW", 0x007F0000, [("LEVEL", 23, 0, "clip_level", None)]),
    ("CLIP_LIMIT", 0x10C, "RW", 0x00000010, [("LIMIT", 15, 0, "clip_limit", None)]),
    ("DEAD_FLOOR", 0x110, "RW", 0x00000100, [("FLOOR", 31, 0, "dead_floor", None)]),
    ("DET_CTRL", 0x114, "RW", 0x004000FF, [
        ("MASK", 7, 0, "det_mask", None),
        ("PRE_BANK", 8, 8, "pre_bank", None),
        ("POST_BANK", 9, 9, "post_bank", None),
        ("HOLD", 27, 16, "det_hold", None),
    ]),
    ("REF_LEN", 0x118, "RW", 0x04000400, [
        ("PRE", 12, 0, "pre_len", None),
        ("POST", 28, 16, "post_len", None),
    ]),
    ("DET_THETA", 0x11C, "RW", 0x00002000, [("THETA", 15, 0, "det_theta", None)]),
    ("L_NOM", 0x120, "RW", 0x00003000, [("LENGTH", 23, 0, "l_nom", None)]),
    ("POST_MARGIN", 0x124, "RW", 0x00000100, [("MARGIN", 15, 0, "post_margin", None)]),
    ("SWEEP_DELAY", 0x128, "RW", 0x00000000, [("DELAY", 31, 0, "sweep_delay", None)]),
    ("BLOCK_FMT", 0x12C, "RW", 0x000000A1, [
        ("OSR_LOG2", 1, 0, "osr_log2", None),
        ("N_LOG2", 7, 4, "n_log2", None),
        ("CP_MODE", 8, 8, "cp_mode", None),
        ("MAP_BANK", 9, 9, "map_bank", None),
    ]),
    ("GUARD", 0x130, "RW", 0x00200080, [
        ("LG", 12, 0, "lg", None),
        ("LPC", 28, 16, "lpc", None),
    ]),
    ("D0", 0x134, "RW", 0x00000800, [("OFFSET", 23, 0, "d0", None)]),
    ("NBLK", 0x138, "RW", 0x00000004, [("COUNT", 15, 0, "nblk", None)]),
    ("PILOT", 0x13C, "RW", 0x00021F00, [
        ("K0", 12, 0, "pilot_k0", None),
        ("DP_LOG2", 19, 16, "pilot_dp_log2", None),
    ]),
    # One bit wider than pilot_count so that the P <= 2,048 rule sees 4,096.
    ("PILOT_COUNT", 0x140, "RW", 0x00000080, [("COUNT", 12, 0, "pilot_count", None)]),
    ("OMP", 0x144, "RW", 0x01000110, [
        ("S_MAX", 5, 0, "s_max", None),
        ("O_LOG2", 9, 8, "omp_o_log2", None),
        ("ETA", 31, 16, "omp_eta", None),
    ]),
    ("CFO_GRID", 0x148, "RW", 0x0080FE00, [
        ("START", 15, 0, "cfo_start", None),
        ("STEP", 31, 16, "cfo_step", None),
    ]),
    ("CFO_CTRL", 0x14C, "RW", 0x00000809, [
        ("COUNT", 5, 0, "cfo_count", None),
        ("REFINE", 11, 8, "cfo_refine", None),
    ]),
    ("RESAMPLER", 0x150, "RW", 0x00000020, [
        ("TAPS", 6, 0, "rs_taps", None),
        ("BANK", 8, 8, "rs_bank", None),
    ]),
    ("OUTPUT", 0x154, "RW", 0x0100FF01, [
        ("MODULATION", 1, 0, "modulation", None),
        ("CIR_EN", 4, 4, "cir_enable", None),
        ("STATS_EN", 5, 5, "stats_enable", None),
        ("SNAP_EN", 6, 6, "snap_enable", None),
        ("HYDRO_MASK", 15, 8, "hydro_mask", None),
        ("LLR_GAIN", 31, 16, "llr_gain", None),
    ]),
    ("JOB_WATCHDOG", 0x158, "RW", 0x00000000, [("CYCLES", 31, 0, "job_watchdog", None)]),
    ("RING_BASE_LO", 0x15C, "RW", 0x00000000, [("ADDR", 31, 0, "ring_base[31:0]", None)]),
    ("RING_BASE_HI", 0x160, "RW", 0x00000000, [("ADDR", 7, 0, "ring_base[39:32]", None)]),
    ("RING_SIZE", 0x164, "RW", 0x00000010, [("LOG2", 4, 0, "ring_log2", None)]),
    ("REFINE", 0x168, "RW", 0x00400000, [
        ("ENABLE", 0, 0, "refine_enable", None),
        ("WIN", 27, 16, "refine_win", None),
    ]),
]

# Words per table bank and their format
TABLES = [
    ("PREAMBLE", 4096, "one sample per word, I in bits 7:0 and Q in bits 15:8"),
    ("POSTAMBLE", 4096, "one sample per word, I in bits 7:0 and Q in bits 15:8"),
    ("MAP", 1024, "eight 4-bit map entries per word, subcarrier 8w + k in bits 4k+3:4k"),
    ("DDC_FIR", 32, "one signed 18-bit tap per word, bits 17:0"),
    ("RS_PROTO", 65 * 64, "one signed 18-bit coefficient per word, index phase*64 + tap"),
]

COMMIT_RESULTS = [("NONE", 0), ("BUSY", 1), ("PENDING", 2), ("APPLIED", 3), ("REFUSED", 4)]

ACCESS_CODE = {"RW": 0, "RO": 1, "W1C": 2, "WO": 3}


def camel(name):
    return "".join(part.capitalize() for part in name.lower().split("_"))


def read_enum(text, type_name):
    match = re.search(r"typedef enum[^{]*\{([^}]*)\}\s*" + type_name + r"\s*;", text)
    if not match:
        sys.exit(f"regmap: enum {type_name} not found in {PKG}")
    values = []
    body = re.sub(r"//[^\n]*", "", match.group(1))
    for name, value in re.findall(r"(\w+)\s*=\s*(?:\d+'d)?(\d+)", body):
        values.append((name, int(value)))
    return values


def read_mode_fields(text):
    match = re.search(r"typedef struct packed \{((?:(?!typedef).)*?)\}\s*eu_mode_t\s*;", text, re.S)
    if not match:
        sys.exit("regmap: eu_mode_t not found")
    widths = {"ch_mask_t": 8, "addr_t": 40, "modulation_e": 2, "logic": 1}
    fields = {}
    for line in match.group(1).splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        decl = re.match(r"(\w+)(?:\s+signed)?\s*(?:\[(\d+):0\])?\s*(\w+)\s*;", line)
        if not decl:
            sys.exit(f"regmap: cannot parse eu_mode_t line: {line}")
        kind, msb, name = decl.groups()
        fields[name] = int(msb) + 1 if msb else widths[kind]
    return fields


def expand_registers(irq_bits):
    regs = []
    for name, offset, access, reset, fields in REGISTERS:
        if fields == "IRQ":
            fields = [(bit_name, bit, bit, None, None) for bit_name, bit in irq_bits]
        regs.append({"name": name, "offset": offset, "access": access, "reset": reset, "fields": fields})
    for reg in list(regs):
        if reg["offset"] >= SHADOW_FIRST:
            regs.append({"name": "ACTIVE_" + reg["name"], "offset": reg["offset"] + ACTIVE_DELTA,
                         "access": "RO", "reset": reg["reset"], "fields": reg["fields"], "active": True})
    return regs


def field_mask(msb, lsb):
    return ((1 << (msb - lsb + 1)) - 1) << lsb


def masks(reg):
    """Bits that a write changes and bits that read back."""
    write, read = 0, 0
    for _, msb, lsb, _, access in reg["fields"]:
        bits = field_mask(msb, lsb)
        kind = access or reg["access"]
        if kind in ("RW", "W1C", "WO"):
            write |= bits
        if kind in ("RW", "RO", "W1C"):
            read |= bits
    if reg["access"] == "RO":
        write = 0
    return write, read


def check(regs, mode_fields):
    offsets = set()
    for reg in regs:
        if reg["offset"] in offsets or reg["offset"] % 4:
            sys.exit(f"regmap: bad or repeated offset of {reg['name']}")
        offsets.add(reg["offset"])
        used = 0
        for fname, msb, lsb, _, _ in reg["fields"]:
            bits = field_mask(msb, lsb)
            if used & bits or msb > 31:
                sys.exit(f"regmap: overlapping field {reg['name']}.{fname}")
            used |= bits
        if reg["reset"] & ~used:
            sys.exit(f"regmap: reset of {reg['name']} sets unused bits")
    mapped = {}
    for reg in regs:
        if reg.get("active"):
            continue
        for fname, msb, lsb, mode, _ in reg["fields"]:
            if mode is None:
                continue
            base = mode.split("[")[0]
            mapped[base] = mapped.get(base, 0) + msb - lsb + 1
    for name, width in mode_fields.items():
        got = mapped.get(name, 0)
        # PILOT_COUNT keeps one extra bit for the range check.
        if got != width and not (name == "pilot_count" and got == width + 1):
            sys.exit(f"regmap: eu_mode_t.{name} is {width} bits, map gives {got}")
    for name in mapped:
        if name not in mode_fields:
            sys.exit(f"regmap: {name} is not an eu_mode_t field")


def c_header(regs, enums):
    out = ["/* Generated by scripts/regmap.py from the eu_regs register map. Do not edit. */",
           "#ifndef EU_UAM_RX_REGS_H", "#define EU_UAM_RX_REGS_H", ""]
    out.append("/* Register offsets from the APB base, reset values and fields */")
    out.append(f"#define EU_ACTIVE_DELTA 0x{ACTIVE_DELTA:03X}u")
    for reg in regs:
        if reg.get("active"):
            continue
        name = reg["name"]
        out.append("")
        out.append(f"#define EU_REG_{name} 0x{reg['offset']:03X}u")
        out.append(f"#define EU_REG_{name}_RESET 0x{reg['reset']:08X}u")
        for fname, msb, lsb, _, _ in reg["fields"]:
            out.append(f"#define EU_{name}_{fname}_SHIFT {lsb}u")
            out.append(f"#define EU_{name}_{fname}_MASK 0x{field_mask(msb, lsb):08X}u")
    out.append("")
    out.append("/* Active set, read only */")
    for reg in regs:
        if reg.get("active"):
            out.append(f"#define EU_REG_{reg['name']} 0x{reg['offset']:03X}u")
    out.append("")
    out.append("/* COMMIT_STATUS.RESULT */")
    for name, value in COMMIT_RESULTS:
        out.append(f"#define EU_COMMIT_{name} {value}u")
    out.append("")
    out.append("/* Tables for TBL_SEL.TABLE, and words per bank */")
    for (name, depth, word_format), (_, value) in zip(TABLES, enums["table_e"]):
        out.append(f"#define EU_TBL_{name} {value}u /* {word_format} */")
        out.append(f"#define EU_TBL_{name}_WORDS {depth}u")
    for title, key, prefix in (("Range rules for COMMIT_STATUS.RULE", "rule_e", "EU_RULE_"),
                               ("Job and completion status codes", "status_e", "EU_STATUS_"),
                               ("Subcarrier map entry kinds", "map_kind_e", "EU_MAP_"),
                               ("Modulations for OUTPUT.MODULATION", "modulation_e", "EU_MOD_")):
        out.append("")
        out.append(f"/* {title} */")
        strip = {"rule_e": "Rule", "status_e": "Status", "map_kind_e": "Map", "modulation_e": "Mod"}[key]
        for name, value in enums[key]:
            out.append(f"#define {prefix}{snake(name[len(strip):])} {value}u")
    out.append("")
    out.append("/* Interrupt bits of IRQ_STATUS, IRQ_ENABLE and IRQ_PENDING */")
    for name, value in enums["irq_bit_e"]:
        out.append(f"#define EU_IRQ_{snake(name[3:])} (1u << {value})")
    out += ["", "#endif"]
    return "\n".join(out) + "\n"


def snake(name):
    return re.sub(r"(?<=[a-z])(?=[A-Z0-9])", "_", name).upper()


def sv_include(regs, enums):
    count = len(regs)
    out = ["// Generated by scripts/regmap.py from the eu_regs register map. Do not edit.", ""]
    out.append("// OFFSETS AND FIELDS")
    out.append(f"localparam int unsigned EuActiveDelta = 'h{ACTIVE_DELTA:03X};")
    for reg in regs:
        if reg.get("active"):
            continue
        name = camel(reg["name"])
        out.append(f"localparam logic [11:0] EuReg{name} = 12'h{reg['offset']:03X};")
        for fname, msb, lsb, _, _ in reg["fields"]:
            field = name + camel(fname)
            out.append(f"localparam int unsigned Eu{field}Lsb = {lsb};")
            out.append(f"localparam int unsigned Eu{field}Width = {msb - lsb + 1};")
    out.append("")
    out.append("// EVERY REGISTER")
    out.append("// Access codes: 0 RW, 1 RO, 2 W1C, 3 WO.")
    out.append(f"localparam int unsigned EuRegCount = {count};")
    rows = {"EuRegOffset": [], "EuRegAccess": [], "EuRegReset": [], "EuRegWriteMask": [], "EuRegReadMask": []}
    names = []
    for reg in regs:
        write, read = masks(reg)
        rows["EuRegOffset"].append(f"12'h{reg['offset']:03X}")
        rows["EuRegAccess"].append(f"2'd{ACCESS_CODE[reg['access']]}")
        rows["EuRegReset"].append(f"32'h{reg['reset']:08X}")
        rows["EuRegWriteMask"].append(f"32'h{write:08X}")
        rows["EuRegReadMask"].append(f"32'h{read:08X}")
        names.append(f"\"{reg['name']}\"")
    types = {"EuRegOffset": "logic [11:0]", "EuRegAccess": "logic [1:0]", "EuRegReset": "logic [31:0]",
             "EuRegWriteMask": "logic [31:0]", "EuRegReadMask": "logic [31:0]"}
    for key, values in rows.items():
        out.append(f"localparam {types[key]} {key} [EuRegCount] = '{{")
        out.append(",\n".join("  " + v for v in values))
        out.append("};")
    out.append("localparam string EuRegName [EuRegCount] = '{")
    out.append(",\n".join("  " + n for n in names))
    out.append("};")
    out.append("")
    out.append("// COMMIT RESULTS")
    for name, value in COMMIT_RESULTS:
        out.append(f"localparam logic [2:0] EuCommit{camel(name)} = 3'd{value};")
    out.append("")
    out.append("// TABLE SIZES")
    for (name, depth, _), (_, value) in zip(TABLES, enums["table_e"]):
        out.append(f"localparam int unsigned EuTbl{camel(name)}Words = {depth};")
    return "\n".join(out) + "\n"


def verible_format(text):
    """Return text in verible-verilog-format's layout, as make lint requires of every RTL file."""
    return subprocess.run(["verible-verilog-format", "-"], input=text, capture_output=True,
                          text=True, check=True).stdout


def main():
    parser = argparse.ArgumentParser(description="Write the C header and testbench include of the register map.")
    parser.add_argument("--check", action="store_true", help="fail if a generated file is out of date")
    args = parser.parse_args()

    text = PKG.read_text()
    enums = {key: read_enum(text, key)
             for key in ("rule_e", "status_e", "table_e", "map_kind_e", "modulation_e", "irq_bit_e")}
    irq_bits = [(snake(name[3:]), value) for name, value in enums["irq_bit_e"]]
    regs = expand_registers(irq_bits)
    check(regs, read_mode_fields(text))

    outputs = {C_HEADER: c_header(regs, enums), SV_INCLUDE: verible_format(sv_include(regs, enums))}
    stale = False
    for path, content in outputs.items():
        if args.check:
            if not path.exists() or path.read_text() != content:
                print(f"regmap: {path.relative_to(ROOT)} is out of date")
                stale = True
        else:
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(content)
    return 1 if stale else 0


if __name__ == "__main__":
    sys.exit(main())
