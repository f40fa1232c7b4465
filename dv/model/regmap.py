import re
from pathlib import Path

import numpy as np

from mode import FIR_COEF_FRAC, RS_COEF_FRAC, RS_PHASES

MAP_PATH = Path(__file__).resolve().parents[1] / "tb" / "eu_reg_map.svh"

TABLE_PREAMBLE = 0
TABLE_POSTAMBLE = 1
TABLE_MAP = 2
TABLE_DDC_FIR = 3
TABLE_RS_PROTO = 4

COMMIT_APPLIED = 3
COMMIT_PENDING = 2
COMMIT_REFUSED = 4

RULES = {
    "none": 0, "decimation": 1, "osr": 2, "carrier": 3, "subcarriers": 4, "guard": 5,
    "pilots": 6, "sparsity": 7, "dictionary": 8, "reference": 9, "packet": 10, "ring": 11,
    "ring_busy": 12, "cfo_grid": 13, "resampler": 14, "detector": 15, "refine": 16,
}


class RegisterMap:
    def __init__(self, path=MAP_PATH):
        text = Path(path).read_text()
        self.params = {}
        for name, value in re.findall(r"localparam\s+[^=;]*?\b(Eu\w+)\s*=\s*([^;]+);", text):
            value = value.strip()
            match = re.fullmatch(r"(?:\d+)?'h([0-9A-Fa-f_]+)", value)
            if match:
                self.params[name] = int(match.group(1).replace("_", ""), 16)
            elif re.fullmatch(r"\d+", value):
                self.params[name] = int(value)
        names = self._array(text, "EuRegName")
        resets = self._array(text, "EuRegReset")
        self.reset_values = {name.strip('"'): int(v.split("'h")[1], 16) for name, v in zip(names, resets)}

    @staticmethod
    def _array(text, name):
        body = re.search(name + r"\s*\[[^]]*\]\s*=\s*'\{(.*?)\};", text, re.S).group(1)
        return [item.strip() for item in body.split(",") if item.strip()]

    def offset(self, reg):
        return self.params["EuReg" + reg]

    def field(self, reg, name):
        return self.params[f"Eu{reg}{name}Lsb"], self.params[f"Eu{reg}{name}Width"]

    def pack(self, reg, **fields):
        word = 0
        for name, value in fields.items():
            lsb, width = self.field(reg, name)
            word |= (int(value) & ((1 << width) - 1)) << lsb
        return word

    def get(self, reg, name, word):
        lsb, width = self.field(reg, name)
        return (word >> lsb) & ((1 << width) - 1)


def mode_registers(regs, mode, ring_base, bank=0, det_mask=None, chain_bank=0):
    """Shadow register writes that set up one mode, in (offset, value) pairs.

    bank selects the references and the map, chain_bank the DDC FIR and resampler prototype."""
    f = {
        "NcoWord": dict(Word=mode.nco_word),
        "Cic": dict(Ratio=mode.cic_ratio, Shift=mode.cic_shift, FirBank=chain_bank, HealthLog2=10),
        "ClipLevel": dict(Level=int(0.98 * (2 ** 23))),
        "ClipLimit": dict(Limit=16),
        "DeadFloor": dict(Floor=16),
        "DetCtrl": dict(Mask=mode.det_mask if det_mask is None else det_mask, PreBank=bank,
                        PostBank=bank, Hold=mode.det_hold),
        "RefLen": dict(Pre=mode.pre_len, Post=mode.post_len),
        "DetTheta": dict(Theta=int(round(mode.det_theta * 65536))),
        "LNom": dict(Length=mode.l_nom),
        "PostMargin": dict(Margin=mode.post_margin),
        "SweepDelay": dict(Delay=int(round(mode.sweep_delay * 256)) & 0xFFFFFFFF),
        "Refine": dict(Enable=int(getattr(mode, "refine_enable", False)),
                       Win=getattr(mode, "refine_win", 64)),
        "BlockFmt": dict(OsrLog2=mode.osr.bit_length() - 1, NLog2=mode.n.bit_length() - 1,
                         CpMode=int(mode.cp_mode), MapBank=bank),
        "Guard": dict(Lg=mode.lg, Lpc=mode.lpc),
        "D0": dict(Offset=mode.d0),
        "Nblk": dict(Count=mode.nblk),
        "Pilot": dict(K0=mode.pilot_k0, DpLog2=mode.pilot_dp.bit_length() - 1),
        "PilotCount": dict(Count=mode.pilot_count),
        "Omp": dict(SMax=mode.s_max, OLog2=mode.omp_o.bit_length() - 1,
                    Eta=int(round(mode.omp_eta * 256))),
        "CfoGrid": dict(Start=mode.cfo_start & 0xFFFF, Step=mode.cfo_step),
        "CfoCtrl": dict(Count=mode.cfo_count, Refine=mode.cfo_refine),
        "Resampler": dict(Taps=mode.rs_taps, Bank=chain_bank),
        "Output": dict(Modulation={"bpsk": 0, "qpsk": 1, "16qam": 2, "64qam": 3}[mode.modulation],
                       CirEn=1, StatsEn=0, SnapEn=0, HydroMask=mode.hydro_mask,
                       LlrGain=int(round(mode.llr_gain * 256))),
        "JobWatchdog": dict(Cycles=0),
        "RingBaseLo": dict(Addr=ring_base & 0xFFFFFFFF),
        "RingBaseHi": dict(Addr=ring_base >> 32),
        "RingSize": dict(Log2=mode.ring_log2),
    }
    return [(regs.offset(reg), regs.pack(reg, **fields)) for reg, fields in f.items()]


# TABLE WORDS
def reference_words(ref):
    """8-bit I in bits 7:0 and Q in bits 15:8 of each word."""
    re_part = np.asarray(np.real(ref), dtype=int) & 0xFF
    im_part = np.asarray(np.imag(ref), dtype=int) & 0xFF
    return [int(i | (q << 8)) for i, q in zip(re_part, im_part)]


def map_words(kinds, pilot_bins, pilot_codes):
    """Eight 4-bit entries a word, subcarrier k in bits 4 (k mod 8) + 3 to 4 (k mod 8)."""
    entries = np.asarray(kinds, dtype=int).copy()
    entries[pilot_bins] |= np.asarray(pilot_codes, dtype=int) << 2
    words = []
    for base in range(0, len(entries), 8):
        word = 0
        for i, entry in enumerate(entries[base:base + 8]):
            word |= int(entry) << (4 * i)
        words.append(word)
    return words


def coef_words(values, frac_bits):
    """Signed 18-bit coefficients in bits 17:0."""
    return [int(v) & 0x3FFFF for v in np.round(np.asarray(values) * 2 ** frac_bits).astype(int)]


def fir_words(taps):
    return coef_words(taps, FIR_COEF_FRAC)


def proto_words(mode):
    """Phase-major prototype, word phase * 64 + tap, phases 0 to 64."""
    proto = mode.tables["rs_proto"]
    words = []
    for phase in range(RS_PHASES + 1):
        row = np.zeros(64)
        for tap in range(mode.rs_taps):
            row[tap] = proto[phase + RS_PHASES * tap]
        words.extend(coef_words(row, RS_COEF_FRAC))
    return words
