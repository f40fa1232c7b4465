from dataclasses import dataclass, field
from fractions import Fraction

import numpy as np
from scipy import signal

BCLK_HZ = 24.576e6
FS_HZ = BCLK_HZ / 64
CORE_HZ = 333e6

MAP_NULL = 0
MAP_PILOT = 1
MAP_DATA = 2

BITS_PER_SYMBOL = {"bpsk": 1, "qpsk": 2, "16qam": 4, "64qam": 6}
MODULATION_CODE = {"bpsk": 0, "qpsk": 1, "16qam": 2, "64qam": 3}

CIC_ORDER = 5          # stages of the decimating CIC
FIR_COEF_FRAC = 17     # DDC FIR taps, signed 18-bit with 17 fractional bits
RS_COEF_FRAC = 17      # resampler prototype, same format
RS_PHASES = 64
REFINE_WIN_MAX = 1024
REFINE_COARSE_ERROR = 32   # fb samples of coarse peak error in the lower bound of W_r
HFM_SWEEP_FRACTION = 0.39375  # swept band of the default sweeps, as a fraction of fb


@dataclass
class Mode:
    fc_hz: float = 60e3
    cic_ratio: int = 2
    osr: int = 2
    n: int = 256
    lg: int = 32
    lpc: int = 8
    cp_mode: bool = False
    nblk: int = 3
    edge_nulls: int = 16           # nulls at each band edge
    inband_null_every: int = 8     # every 8th free subcarrier is a null, 0 for none
    pilot_dp: int = 2
    pilot_wrap: bool = True        # comb crosses DC and spans the used band, else the lower half only
    omp_o: int = 2
    s_max: int = 14
    omp_eta: float = 1.5
    cfo_count: int = 9
    cfo_step: int = 64             # 1/256 subcarrier
    cfo_start: int = -256
    cfo_refine: int = 8
    modulation: str = "qpsk"
    llr_gain: float = 1.0          # quantized to 8.8 by the host
    pre_len: int = 128
    post_len: int = 128
    gap: int = 32                  # fb samples between preamble and first block, and last block and postamble
    det_theta: float = 0.25
    det_hold: int = 48
    post_margin: int = 16
    rs_taps: int = 64
    det_mask: int = 0xFF
    hydro_mask: int = 0xFF
    ring_log2: int = 14
    stats_enable: bool = False
    snap_enable: bool = False
    seed: int = 1
    sweep_delay: float = 0.0       # fb samples per unit scale, filled by set_sweep_delay()
    reference: str = "lfm"         # "hfm" for hyperbolic sweeps over sweep_hz
    sweep_hz: float = 0.0
    refine_enable: bool = False
    refine_win: int = 64           # W_r, the reset value of REFINE
    tables: dict = field(default_factory=dict)

    # DERIVED RATES
    @property
    def fs(self):
        return FS_HZ

    @property
    def fb(self):
        return FS_HZ / (2 * self.cic_ratio)

    @property
    def bw(self):
        return self.fb / self.osr

    @property
    def nco_word(self):
        return int(round(self.fc_hz / FS_HZ * 2 ** 32)) & 0xFFFFFFFF

    @property
    def fc_exact(self):
        return self.nco_word / 2 ** 32 * FS_HZ

    @property
    def block_fb(self):
        return self.osr * (self.n + self.lg)

    @property
    def d0(self):
        return self.pre_len + self.gap

    @property
    def l_nom(self):
        return self.d0 + self.nblk * self.block_fb + self.gap

    @property
    def packet_fb(self):
        return self.l_nom + self.post_len

    @property
    def cic_shift(self):
        return int(round(CIC_ORDER * np.log2(self.cic_ratio)))

    # SUBCARRIER MAP
    def signed_index(self, k):
        k = np.asarray(k)
        return np.where(k >= self.n // 2, k - self.n, k)

    def used_band(self):
        half = self.n // 2 - self.edge_nulls
        return -half, half - 1

    @property
    def pilot_k0(self):
        return -(self.n // 2) + self.edge_nulls

    @property
    def pilot_count(self):
        span = self.n - 2 * self.edge_nulls if self.pilot_wrap else self.n // 2 - self.edge_nulls
        return span // self.pilot_dp

    def pilot_bins(self):
        return (self.pilot_k0 + self.pilot_dp * np.arange(self.pilot_count)) % self.n

    def pilot_signed(self):
        return self.signed_index(self.pilot_bins())

    def subcarrier_map(self):
        """Pilot comb from the lower band edge, data and a few nulls elsewhere."""
        kind = np.full(self.n, MAP_NULL, dtype=int)
        low, high = self.used_band()
        kind[self.pilot_bins()] = MAP_PILOT
        free = 0
        for ks in range(low, high + 1):
            k = ks % self.n
            if kind[k] == MAP_PILOT:
                continue
            free += 1
            if self.inband_null_every and free % self.inband_null_every == 0:
                continue
            kind[k] = MAP_DATA
        return kind

    def data_bins(self):
        return np.flatnonzero(self.subcarrier_map() == MAP_DATA)

    def null_bins(self):
        return np.flatnonzero(self.subcarrier_map() == MAP_NULL)

    def pilot_symbols(self):
        rng = np.random.default_rng(0xC0FFEE + self.n)
        return rng.integers(0, 4, self.pilot_count)

    @property
    def bits_per_block(self):
        return len(self.data_bins()) * BITS_PER_SYMBOL[self.modulation]

    # RANGE RULES OF THE SPECIFICATION
    def rule_violations(self):
        errors = []
        if not 1 <= self.cic_ratio <= 64:
            errors.append("decimation")
        if self.osr not in (2, 4):
            errors.append("osr")
        if not (0.99 * self.fc_hz - self.bw / 2 > 0 and 1.01 * self.fc_hz + self.bw / 2 < 0.45 * FS_HZ):
            errors.append("carrier")
        if self.n not in [2 ** i for i in range(7, 14)]:
            errors.append("subcarriers")
        if not self.lpc < self.lg or self.lg < 0:
            errors.append("guard")
        p = self.pilot_count
        last = self.pilot_k0 + (p - 1) * self.pilot_dp
        if not 32 <= p <= min(2048, self.n // self.pilot_dp) or self.pilot_k0 < -(self.n // 2) \
                or last > self.n // 2 - 1:
            errors.append("pilots")
        if not 1 <= self.s_max <= min(32, p // 4):
            errors.append("sparsity")
        if self.omp_o > self.pilot_dp or self.lg >= self.n // self.pilot_dp:
            errors.append("dictionary")
        if not (64 <= self.pre_len <= 4096 and 64 <= self.post_len <= 4096):
            errors.append("reference")
        # The postamble window's largest excess over L_nom (its half width, the hold window and
        # eight samples of peak choice and fine timing) and its largest shortfall. Claims are
        # sized at those scales, the sweep correction at both ends of the range.
        spread = self.l_nom * 10486 // 2 ** 20 + 1
        scale_high = spread + self.post_margin + self.det_hold + 8
        scale_low = spread + self.post_margin + 4
        if self.refine_enable:
            span = self.l_nom + self.post_len + 2 * self.refine_win + 8
            sweep_raw = abs(int(round(self.sweep_delay * 256)))
            claim = (Fraction(span * (self.l_nom + scale_high), self.l_nom)
                     + Fraction(sweep_raw * (scale_high + scale_low), 256 * self.l_nom)
                     + 2 * self.rs_taps + 32)
            if not self.osr * self.lg + REFINE_COARSE_ERROR <= self.refine_win <= REFINE_WIN_MAX \
                    or claim > 2 ** self.ring_log2:
                errors.append("refine")
        if 4 * scale_high > self.l_nom:
            errors.append("window")
        return errors


# HOST TABLES
def quantize(values, frac_bits, width=18):
    scale = 2 ** frac_bits
    limit = 2 ** (width - 1) - 1
    return np.clip(np.round(np.asarray(values) * scale), -limit - 1, limit).astype(int)


def cic_response(freq_norm, ratio, order=CIC_ORDER):
    """Normalized magnitude of the CIC at its input rate, freq in cycles per input sample."""
    f = np.asarray(freq_norm, dtype=float)
    num = np.sin(np.pi * f * ratio)
    den = ratio * np.sin(np.pi * f)
    with np.errstate(invalid="ignore", divide="ignore"):
        resp = np.where(np.abs(den) < 1e-12, 1.0, num / den)
    return np.abs(resp) ** order


def cic_fine_gain(mode):
    """Gain that cic_shift leaves when R^5 is not a power of two, which the FIR takes out."""
    return 2.0 ** mode.cic_shift / mode.cic_ratio ** CIC_ORDER


def design_ddc_fir(mode, taps=32):
    """FIR at 2 fb that decimates by 2 and flattens the CIC droop over the signal band."""
    rate = 2 * mode.fb
    # The passband includes the carrier Doppler of +-1%. The stopband starts at B where that
    # leaves room, because the CIC aliases the mixer image at -2 fc next to the band.
    passband = mode.bw / 2 + 0.01 * mode.fc_hz
    stopband = max(min(mode.bw, mode.fb - passband), passband + mode.fb / 10)
    edge, stop = passband / rate, stopband / rate
    pass_grid = np.linspace(0, edge, 64)
    stop_grid = np.linspace(stop, 0.5, 64)
    if mode.cic_ratio > 1:
        droop = cic_response(pass_grid / mode.cic_ratio, mode.cic_ratio)
    else:
        droop = np.ones_like(pass_grid)
    freqs = np.concatenate([pass_grid, stop_grid])
    want = np.concatenate([cic_fine_gain(mode) / droop, np.zeros(64)])
    weights = np.concatenate([np.ones(64), 100 * np.ones(64)])
    basis = 2 * np.cos(2 * np.pi * np.outer(freqs, np.arange(taps // 2) + 0.5))
    half, *_ = np.linalg.lstsq(basis * weights[:, None], want * weights, rcond=None)
    h = np.concatenate([half[::-1], half])
    return quantize(h, FIR_COEF_FRAC) / 2 ** FIR_COEF_FRAC


def design_rs_proto(mode):
    """Prototype of RS_PHASES * rs_taps + 1 points, unity gain per phase, centred at zero."""
    length = mode.rs_taps * RS_PHASES + 1
    beta = signal.kaiser_beta(70.0)
    h = signal.firwin(length, 1 / (RS_PHASES * mode.osr), window=("kaiser", beta))
    return h / h.sum() * RS_PHASES


def proto_table(mode, proto):
    """Phase-major table: entry [phase][tap] for phases 0 to RS_PHASES."""
    taps = mode.rs_taps
    table = np.zeros((RS_PHASES + 1, taps))
    for phase in range(RS_PHASES + 1):
        table[phase] = proto[phase + RS_PHASES * np.arange(taps)][::-1]
    return table


def lfm_reference(length, sweep_fraction, up=True):
    """Unit-amplitude linear chirp over +-sweep_fraction/2 cycles per sample."""
    t = np.arange(length) - (length - 1) / 2
    rate = sweep_fraction / length
    phase = np.pi * rate * t ** 2
    ref = np.exp(1j * phase if up else -1j * phase)
    return ref


# HYPERBOLIC SWEEPS
def hfm_reference(length, fc_hz, fb_hz, sweep_hz):
    """Baseband of a passband sweep whose period falls linearly from fc - sweep/2 to fc + sweep/2.

    Dilating such a sweep only moves it in time, so the correlation loses nothing to the scale.
    """
    f_low, f_high = fc_hz - sweep_hz / 2, fc_hz + sweep_hz / 2
    t = np.arange(length) / fb_hz
    rate = (1 / f_low - 1 / f_high) * fb_hz / length
    phase = -np.log1p(-rate * f_low * t) / rate - fc_hz * t
    phase -= phase[length // 2]
    return np.exp(2j * np.pi * phase)


def hfm_sweep_delay(length, fc_hz, sweep_hz):
    """Peak shift of the sweep in fb samples per unit scale, the host's sweep_delay."""
    return length * (fc_hz + sweep_hz / 2) / sweep_hz


def use_hfm(mode, sweep_hz=None):
    """Hyperbolic preamble and postamble over sweep_hz (0.39 fb unless given) and their
    sweep_delay. SWEEP_DELAY is one register, so both references must have one length."""
    if mode.pre_len != mode.post_len:
        raise ValueError("HFM references of unequal length have unequal sweep delays")
    mode.reference = "hfm"
    mode.sweep_hz = HFM_SWEEP_FRACTION * mode.fb if sweep_hz is None else sweep_hz
    hfm_tables(mode)
    mode.sweep_delay = hfm_sweep_delay(mode.pre_len, mode.fc_exact, mode.sweep_hz)
    return mode


def hfm_tables(mode):
    for name, length in (("pre", mode.pre_len), ("post", mode.post_len)):
        sweep = hfm_reference(length, mode.fc_exact, mode.fb, mode.sweep_hz)
        mode.tables[name] = quantize_reference(sweep)


def quantize_reference(ref):
    scale = 127 / np.max(np.abs(np.concatenate([ref.real, ref.imag])))
    return np.round(ref.real * scale) + 1j * np.round(ref.imag * scale)


def build_tables(mode):
    used = (mode.n // 2 - mode.edge_nulls) / mode.n
    sweep = 0.9 * 2 * used / mode.osr
    mode.tables["pre"] = quantize_reference(lfm_reference(mode.pre_len, sweep, up=True))
    mode.tables["post"] = quantize_reference(lfm_reference(mode.post_len, sweep, up=True))
    if mode.reference == "hfm":
        hfm_tables(mode)
    mode.tables["fir"] = design_ddc_fir(mode)
    proto = design_rs_proto(mode)
    mode.tables["rs_proto"] = quantize(proto, RS_COEF_FRAC) / 2 ** RS_COEF_FRAC
    mode.tables["map"] = mode.subcarrier_map()
    return mode
