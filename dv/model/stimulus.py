from dataclasses import dataclass

import numpy as np

from mode import FS_HZ, MODULATION_CODE
from plant import add_noise_and_quantize, propagate
from transmitter import transmit


@dataclass
class Scenario:
    adc: np.ndarray          # [frames, 8] signed 24-bit
    packets: list            # transmitter output per packet
    starts_s: list           # air arrival of each packet's first path at hydrophone 0
    plants: list
    modes: list


def build_scenario(modes, plants, seed, lead_fb=400, gap_fb=96, tail_fb=None, missing_post=()):
    """Packets in a row, each with its own mode and plant, noise everywhere."""
    rng = np.random.default_rng(seed)
    packets, starts = [], []
    cursor_s = lead_fb / modes[0].fb
    for index, mode in enumerate(modes):
        packets.append(transmit(mode, rng, postamble=index not in missing_post))
        starts.append(cursor_s)
        longest = max(p.scale for p in plants[len(starts) - 1].paths)
        cursor_s += mode.packet_fb / mode.fb * (1 + longest) + 1e-3 + gap_fb / mode.fb
    if tail_fb is None:
        tail_fb = modes[-1].post_len + modes[-1].post_margin + 0.02 * modes[-1].l_nom + 600
    total_frames = int(np.ceil((cursor_s + tail_fb / modes[-1].fb) * FS_HZ))
    clean = np.zeros((total_frames, len(plants[0].snr_db)))
    for mode, plant, packet, start in zip(modes, plants, packets, starts):
        clean += propagate(mode, plant, packet.baseband, start, total_frames, rng)
    first = int(starts[0] * FS_HZ)
    span = int(modes[0].packet_fb / modes[0].fb * FS_HZ)
    reference = np.mean(clean[first:first + span, 0] ** 2)
    adc = add_noise_and_quantize(modes[0], plants[0], clean, reference, rng)
    return Scenario(adc, packets, starts, plants, modes)


def write_adc_hex(path, adc):
    """One ADC frame per line, eight 24-bit two's complement words, channel 0 first."""
    words = np.asarray(adc, dtype=np.int64) & 0xFFFFFF
    with open(path, "w") as out:
        for row in words:
            out.write(" ".join(f"{int(v):06x}" for v in row) + "\n")


def read_adc_hex(path):
    rows = []
    with open(path) as src:
        for line in src:
            if line.strip():
                rows.append([int(v, 16) for v in line.split()])
    words = np.array(rows, dtype=np.int64)
    return np.where(words >= 1 << 23, words - (1 << 24), words)


def mode_fields(mode):
    """Active configuration fields in register units."""
    return {
        "nco_word": mode.nco_word,
        "cic_ratio": mode.cic_ratio,
        "cic_shift": mode.cic_shift,
        "pre_len": mode.pre_len,
        "post_len": mode.post_len,
        "det_theta": int(round(mode.det_theta * 65536)),
        "det_hold": mode.det_hold,
        "det_mask": mode.det_mask,
        "l_nom": mode.l_nom,
        "post_margin": mode.post_margin,
        "osr_log2": mode.osr.bit_length() - 1,
        "n_log2": mode.n.bit_length() - 1,
        "cp_mode": int(mode.cp_mode),
        "lg": mode.lg,
        "lpc": mode.lpc,
        "d0": mode.d0,
        "nblk": mode.nblk,
        "pilot_k0": mode.pilot_k0,
        "pilot_dp_log2": mode.pilot_dp.bit_length() - 1,
        "pilot_count": mode.pilot_count,
        "s_max": mode.s_max,
        "omp_o_log2": mode.omp_o.bit_length() - 1,
        "omp_eta": int(round(mode.omp_eta * 256)),
        "cfo_start": mode.cfo_start & 0xFFFF,
        "cfo_step": mode.cfo_step,
        "cfo_count": mode.cfo_count,
        "cfo_refine": mode.cfo_refine,
        "rs_taps": mode.rs_taps,
        "sweep_delay": int(round(mode.sweep_delay * 256)) & 0xFFFFFFFF,
        "modulation": MODULATION_CODE[mode.modulation],
        "llr_gain": int(round(mode.llr_gain * 256)),
        "hydro_mask": mode.hydro_mask,
        "ring_log2": mode.ring_log2,
    }
