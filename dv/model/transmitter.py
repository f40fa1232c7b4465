from dataclasses import dataclass

import numpy as np
from scipy import signal

from mode import BITS_PER_SYMBOL, MAP_PILOT, MAP_DATA


def pam_levels(bits_per_axis):
    """Level for each axis bit pattern read MSB first: Gray decode, then 2 i - (L - 1)."""
    count = 1 << bits_per_axis
    levels = np.zeros(count)
    for pattern in range(count):
        index, shift = pattern, pattern >> 1
        while shift:
            index ^= shift
            shift >>= 1
        levels[pattern] = 2 * index - (count - 1)
    return levels


def constellation(modulation):
    """Symbol for every bit pattern of a symbol, b0 in the MSB of the pattern."""
    bits = BITS_PER_SYMBOL[modulation]
    if bits == 1:
        return np.array([-1.0 + 0j, 1.0 + 0j])
    per_axis = bits // 2
    levels = pam_levels(per_axis)
    points = np.zeros(1 << bits, dtype=complex)
    for word in range(1 << bits):
        points[word] = levels[word >> per_axis] + 1j * levels[word & ((1 << per_axis) - 1)]
    return points / np.sqrt(np.mean(np.abs(points) ** 2))


def map_bits(bits, modulation):
    width = BITS_PER_SYMBOL[modulation]
    groups = bits.reshape(-1, width)
    words = groups @ (1 << np.arange(width - 1, -1, -1))
    return constellation(modulation)[words]


def qpsk_pilot(symbol_bits):
    """Pilot symbol from the map's 2-bit code, bit 0 for I and bit 1 for Q."""
    sb = np.asarray(symbol_bits)
    return ((2 * (sb & 1) - 1) + 1j * (2 * ((sb >> 1) & 1) - 1)) / np.sqrt(2)


@dataclass
class Packet:
    baseband: np.ndarray      # complex, rate fb
    bits: np.ndarray          # data bits, block by block
    symbols: np.ndarray       # [nblk, n] frequency-domain symbols
    power: float              # mean power of the block section


def build_block_symbols(mode, bits):
    kinds = mode.tables["map"]
    symbols = np.zeros(mode.n, dtype=complex)
    symbols[kinds == MAP_DATA] = map_bits(bits, mode.modulation)
    symbols[mode.pilot_bins()] = qpsk_pilot(mode.pilot_symbols())
    assert np.all(kinds[mode.pilot_bins()] == MAP_PILOT)
    return symbols


def upsample(x, factor):
    if factor == 1:
        return x.copy()
    taps = signal.firwin(24 * factor + 1, 1 / factor, window=("kaiser", 9.0)) * factor
    return signal.resample_poly(x, factor, 1, window=taps)


def transmit(mode, rng, postamble=True):
    """One packet: preamble, nblk OFDM blocks, postamble, gaps of zeros between them."""
    n, lg = mode.n, mode.lg
    bits = rng.integers(0, 2, mode.nblk * mode.bits_per_block)
    symbols = np.zeros((mode.nblk, n), dtype=complex)
    blocks = []
    for blk in range(mode.nblk):
        chunk = bits[blk * mode.bits_per_block:(blk + 1) * mode.bits_per_block]
        symbols[blk] = build_block_symbols(mode, chunk)
        body = np.fft.ifft(symbols[blk]) * np.sqrt(n)
        if mode.cp_mode:
            blocks.append(np.concatenate([body[n - lg:], body]))
        else:
            blocks.append(np.concatenate([body, np.zeros(lg)]))
    section = upsample(np.concatenate(blocks), mode.osr)
    power = np.mean(np.abs(section) ** 2) * (n + lg) / n if not mode.cp_mode else np.mean(np.abs(section) ** 2)

    packet = np.zeros(mode.packet_fb, dtype=complex)
    pre = mode.tables["pre"] / np.sqrt(np.mean(np.abs(mode.tables["pre"]) ** 2)) * np.sqrt(power)
    post = mode.tables["post"] / np.sqrt(np.mean(np.abs(mode.tables["post"]) ** 2)) * np.sqrt(power)
    packet[:mode.pre_len] = pre
    packet[mode.d0:mode.d0 + len(section)] = section
    if postamble:
        packet[mode.l_nom:mode.l_nom + mode.post_len] = post
    return Packet(packet, bits, symbols, power)
