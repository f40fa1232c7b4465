import json
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

import descriptor
import mode as modes
import plant
import receiver
import stimulus
from hostfile import ConfigFile
from regmap import (COMMIT_APPLIED, COMMIT_PENDING, TABLE_DDC_FIR, TABLE_MAP, TABLE_POSTAMBLE,
                    TABLE_PREAMBLE, TABLE_RS_PROTO, RegisterMap, fir_words,
                    map_words, mode_registers, proto_words, reference_words)
from transmitter import qpsk_pilot

RING_BASE = 0x0100_0000
DESC_BASE = 0x0200_0000
LLR_BASE = 0x0300_0000
CIR_BASE = 0x0400_0000
SCRATCH_BASE = 0x0500_0000
STATS_BASE = 0x0600_0000
SNAP_BASE = 0x0700_0000
SLOT_STRIDE = 0x10_0000
REGION_SPACING = 0x100_0000
DESC_COUNT = 4
STATS_RECORD_BYTES = 64
SNAP_SYMBOL_BYTES = 8
# The reset set selects bank 0 of every table and refuses writes to it, so the host loads bank 1.
HOST_BANK = 1


def e2e_mode():
    """N 256, B 48 kHz at OSR 2 with R 2, fc near 60 kHz, ZP guard 32, comb pilots, QPSK."""
    mode = modes.Mode(fc_hz=60.5e3, cic_ratio=2, osr=2, n=256, lg=32, lpc=8, nblk=3,
                      pilot_dp=4, omp_o=2, modulation="qpsk", pre_len=128, post_len=128)
    mode.s_max = mode.pilot_count // 4
    modes.build_tables(mode)
    mode.sweep_delay = receiver.sweep_delay(mode)
    return mode


def worst_budget_mode(nblk=3, fc_hz=60e3):
    """N 256, Dp 2, P 128, O 2, S 32 at B 96 kHz, the worst row of the block budget. A guard of
    48 samples gives 97 atoms, so the S_max chosen ones leave most of the dictionary free."""
    mode = modes.Mode(fc_hz=fc_hz, cic_ratio=1, osr=2, n=256, lg=48, lpc=8, nblk=nblk, edge_nulls=0,
                      pilot_dp=2, omp_o=2, modulation="qpsk", pre_len=128, post_len=128)
    mode.s_max = min(32, mode.pilot_count // 4)
    # The lowest stop threshold the register holds, so every channel takes S_max atoms.
    mode.omp_eta = 1 / 256
    modes.build_tables(mode)
    mode.sweep_delay = receiver.sweep_delay(mode)
    return mode


def short_mode():
    """N 128 at B 96 kHz with one block and the shortest references, a packet of 2.5 ms."""
    mode = modes.Mode(fc_hz=60e3, cic_ratio=1, osr=2, n=128, lg=16, lpc=4, nblk=1, pilot_dp=2,
                      omp_o=2, modulation="qpsk", pre_len=64, post_len=64)
    mode.s_max = min(32, mode.pilot_count // 4)
    modes.build_tables(mode)
    mode.sweep_delay = receiver.sweep_delay(mode)
    return mode


def largest_mode(osr=4):
    """N 8,192 at R 1 (B 96 kHz at OSR 2, 48 kHz at OSR 4), one hydrophone and one block.

    A pilot spacing of 128 gives the fewest pilots the rules allow once the band edges are null.
    Shorter references than 256 let the OFDM block cross the threshold inside the postamble
    window in the model at OSR 4, because the sweep holds few independent samples there."""
    mode = modes.Mode(fc_hz=60e3, cic_ratio=1, osr=osr, n=8192, lg=16, lpc=4, nblk=1,
                      edge_nulls=1024, pilot_dp=128, omp_o=2, modulation="qpsk", pre_len=256,
                      post_len=256, ring_log2=17, hydro_mask=0x01, det_mask=0x01)
    mode.s_max = min(32, mode.pilot_count // 4)
    modes.build_tables(mode)
    mode.sweep_delay = receiver.sweep_delay(mode)
    broken = mode.rule_violations()
    if broken:
        raise ValueError(f"the mode breaks the range rules: {broken}")
    return mode


def align256(count):
    return (count + 255) & ~255


def refine_scratch_bytes(mode):
    """Spans of the eight channels and the reference spectrum that the refinement pass keeps in
    the scratch area ahead of the first block."""
    longest = max(mode.pre_len, mode.post_len)
    span = align256(4 * (longest + 2 * mode.refine_win))
    points = 1 << (longest + 2 * mode.refine_win - 1).bit_length()
    return 512 + 8 * span + 4 * points


def scratch_bytes(mode):
    rs = align256((mode.n + mode.lg) * 4)
    y = align256(mode.n * 4)
    pilots = align256(mode.pilot_count * 4)
    blocks = 512 + (rs + 2 * y + pilots) * 2 * 8
    return max(blocks, refine_scratch_bytes(mode)) if mode.refine_enable else blocks


def llr_bytes(mode):
    return mode.nblk * mode.bits_per_block


def cir_bytes(mode):
    return mode.nblk * 8 * mode.s_max * descriptor.CIR_ENTRY_BYTES


def stats_bytes(mode):
    return mode.nblk * STATS_RECORD_BYTES if mode.stats_enable else 0


def snap_bytes(mode):
    return mode.nblk * len(mode.data_bins()) * SNAP_SYMBOL_BYTES if mode.snap_enable else 0


@dataclass
class Setup:
    mode: modes.Mode
    plants: list
    scene: stimulus.Scenario = None
    results: list = field(default_factory=list)
    clean_results: list = field(default_factory=list)
    modes: list = None          # one mode per packet when the mode changes between packets
    bb: np.ndarray = None       # noisy baseband of the whole scene, kept for the block statistics


def choose_llr_gain(results, target=24.0):
    """Host gain in 8.8 that puts the median data LLR magnitude near target."""
    found = [np.abs(r.llr_float) for r in results if r.llr_float is not None]
    if not found:
        return 1.0
    values = np.concatenate(found)
    gain = target / max(np.median(values), 1e-12)
    return max(round(gain * 256), 1) / 256


def run_model(setup, seed, gap_fb=96, lead_fb=400, missing_post=(), chan_mask=None):
    """Plant and ADC, then the reference receiver on noisy and noise-free samples."""
    mode = setup.mode
    count = len(setup.plants)
    setup.scene = stimulus.build_scenario([mode] * count, setup.plants, seed, gap_fb=gap_fb,
                                          lead_fb=lead_fb, missing_post=missing_post)
    tx = [p.symbols for p in setup.scene.packets]
    bb, setup.results = receiver.receive(mode, setup.scene.adc, tx, chan_mask=chan_mask)
    setup.bb = bb
    if len(setup.results) != count:
        raise RuntimeError(f"the model found {len(setup.results)} packets of {count}")
    mode.llr_gain = choose_llr_gain([r for r in setup.results if r.status == "ok"])
    for r in setup.results:
        if r.llr_float is not None:
            r.llr = receiver.saturate_llr(r.llr_float, mode.llr_gain)

    # The same fading and bits without noise give the channel each block really saw.
    quiet = [plant.Plant(paths=p.paths, snr_db=np.full(len(p.snr_db), 200.0), spacing_s=p.spacing_s,
                         dead=p.dead, clipping=p.clipping) for p in setup.plants]
    clean = stimulus.build_scenario([mode] * count, quiet, seed, gap_fb=gap_fb, lead_fb=lead_fb,
                                    missing_post=missing_post)
    clean_bb = receiver.ddc(mode, clean.adc)
    setup.clean_results = []
    for r in setup.results:
        if r.status != "ok":
            setup.clean_results.append(None)
            continue
        setup.clean_results.append(receiver.process_packet(mode, clean_bb, r.t_pre, r.t_post,
                                                           r.chan_mask, scale=r.scale))
    return bb


def frame_of(setup, packet, fb_offset):
    """ADC frame at which packet's first path is fb_offset samples in."""
    return int((setup.scene.starts_s[packet] + fb_offset / setup.mode.fb) * modes.FS_HZ)


def run_model_modes(setup, seed, gap_fb=96):
    """Packets in different modes of one capture chain; each mode takes over after the last packet."""
    count = len(setup.plants)
    setup.scene = stimulus.build_scenario(setup.modes, setup.plants, seed, gap_fb=gap_fb)
    quiet = [plant.Plant(paths=p.paths, snr_db=np.full(len(p.snr_db), 200.0), spacing_s=p.spacing_s)
             for p in setup.plants]
    clean = stimulus.build_scenario(setup.modes, quiet, seed, gap_fb=gap_fb)
    bb = receiver.ddc(setup.modes[0], setup.scene.adc)
    setup.bb = bb
    clean_bb = receiver.ddc(setup.modes[0], clean.adc)
    setup.results, setup.clean_results = [], []
    start = 0
    for i, mode in enumerate(setup.modes):
        found = [d for d in receiver.detect(mode, bb[start:]) if d.status == "ok"]
        if not found:
            raise RuntimeError(f"the model found no packet {i} in its mode")
        t_pre, t_post = found[0].t_pre + start, found[0].t_post + start
        result = receiver.process_packet(mode, bb, t_pre, t_post, mode.hydro_mask,
                                         setup.scene.packets[i].symbols)
        mode.llr_gain = choose_llr_gain([result])
        result.llr = receiver.saturate_llr(result.llr_float, mode.llr_gain)
        setup.results.append(result)
        setup.clean_results.append(receiver.process_packet(mode, clean_bb, t_pre, t_post, mode.hydro_mask,
                                                           scale=result.scale))
        start = int(np.ceil(t_post)) + mode.post_len
    if len(setup.results) != count:
        raise RuntimeError("packets missing")


def mode_change_config(regs, mode, bank):
    """Tables of the next mode into the other bank, its registers, then a commit left pending."""
    cfg = ConfigFile(regs)
    cfg.table(TABLE_PREAMBLE, bank, reference_words(mode.tables["pre"]))
    cfg.table(TABLE_POSTAMBLE, bank, reference_words(mode.tables["post"]))
    cfg.table(TABLE_MAP, bank, map_words(mode.tables["map"], mode.pilot_bins(), mode.pilot_symbols()))
    for offset, value in output_fields(regs, mode, bank):
        cfg.write(offset, value)
    cfg.commit(COMMIT_PENDING)
    return cfg


def buffer_sizes(setup):
    """LLR, CIR and scratch bytes that fit every packet's mode."""
    every = setup.modes or [setup.mode]
    return (max(llr_bytes(m) for m in every), max(cir_bytes(m) for m in every),
            max(scratch_bytes(m) for m in every))


def slot_stride(setup):
    """Distance between the buffers of two descriptors. It doubles from SLOT_STRIDE until the
    largest buffer fits, so the areas of two jobs never overlap, and every region must still hold
    DESC_COUNT slots before the next region starts."""
    largest = max(*buffer_sizes(setup), *record_sizes(setup))
    stride = SLOT_STRIDE
    while stride < largest:
        stride *= 2
    if stride * DESC_COUNT > REGION_SPACING:
        raise ValueError(f"buffers of {largest} bytes do not fit {DESC_COUNT} slots in a region")
    return stride


def record_sizes(setup):
    """Statistics and snapshot bytes that fit every packet's mode, zero where disabled."""
    every = setup.modes or [setup.mode]
    return max(stats_bytes(m) for m in every), max(snap_bytes(m) for m in every)


def output_fields(regs, mode, bank=HOST_BANK):
    """Shadow writes of the mode with the statistics and snapshot enables of the mode."""
    pairs = []
    for offset, value in mode_registers(regs, mode, RING_BASE, bank=bank, chain_bank=HOST_BANK):
        if offset == regs.offset("Output"):
            for name, enable in (("StatsEn", mode.stats_enable), ("SnapEn", mode.snap_enable)):
                lsb, _ = regs.field("Output", name)
                value = (value & ~(1 << lsb)) | (int(enable) << lsb)
        pairs.append((offset, value))
    return pairs


def host_config(setup, regs, descriptors=2, capture=True):
    """Tables, mode, descriptor ring and checker regions, then capture on unless the testbench
    enables it itself on a pinned frame."""
    mode = setup.mode
    llr_size, cir_size, scratch_size = buffer_sizes(setup)
    stats_size, snap_size = record_sizes(setup)
    stride = slot_stride(setup)
    cfg = ConfigFile(regs)
    cfg.table(TABLE_PREAMBLE, HOST_BANK, reference_words(mode.tables["pre"]))
    cfg.table(TABLE_POSTAMBLE, HOST_BANK, reference_words(mode.tables["post"]))
    cfg.table(TABLE_MAP, HOST_BANK, map_words(mode.tables["map"], mode.pilot_bins(), mode.pilot_symbols()))
    cfg.table(TABLE_DDC_FIR, HOST_BANK, fir_words(mode.tables["fir"]))
    cfg.table(TABLE_RS_PROTO, HOST_BANK, proto_words(mode))
    for offset, value in output_fields(regs, mode):
        cfg.write(offset, value)
    cfg.commit(COMMIT_APPLIED)

    for i in range(DESC_COUNT):
        raw = descriptor.pack_descriptor(
            llr_addr=LLR_BASE + i * stride, llr_size=llr_size,
            cir_addr=CIR_BASE + i * stride, cir_size=cir_size,
            stats_addr=STATS_BASE + i * stride if stats_size else 0, stats_size=stats_size,
            snap_addr=SNAP_BASE + i * stride if snap_size else 0, snap_size=snap_size,
            scratch_addr=SCRATCH_BASE + i * stride, scratch_size=scratch_size)
        cfg.memory(DESC_BASE + i * descriptor.DESC_BYTES, raw)
        cfg.descriptor_region(i, DESC_BASE + i * descriptor.DESC_BYTES, descriptor.DESC_BYTES)
        cfg.output_region(i, LLR_BASE + i * stride, llr_size)
        cfg.output_region(i, CIR_BASE + i * stride, cir_size)
        if stats_size:
            cfg.output_region(i, STATS_BASE + i * stride, stats_size)
        if snap_size:
            cfg.output_region(i, SNAP_BASE + i * stride, snap_size)
    cfg.ring(RING_BASE, mode.ring_log2)

    cfg.write_reg("DescBaseLo", Addr=DESC_BASE & 0xFFFFFFFF)
    cfg.write_reg("DescBaseHi", Addr=DESC_BASE >> 32)
    cfg.write_reg("DescCount", Count=DESC_COUNT)
    cfg.write_reg("DescTail", Index=descriptors)
    cfg.write(regs.offset("IrqEnable"), (1 << 11) - 1)
    if capture:
        cfg.write_reg("Ctrl", CaptureEn=1, DetEn=1)
    return cfg


def dump_list(setup, count):
    llr_size, cir_size, scratch_size = buffer_sizes(setup)
    stats_size, snap_size = record_sizes(setup)
    stride = slot_stride(setup)
    lines = []
    for i in range(count):
        if stats_size:
            lines.append(f"{STATS_BASE + i * stride:010x} {stats_size} stats_{i}.hex")
        if snap_size:
            lines.append(f"{SNAP_BASE + i * stride:010x} {snap_size} snap_{i}.hex")
        lines.append(f"{DESC_BASE + i * descriptor.DESC_BYTES:010x} {descriptor.DESC_BYTES} desc_{i}.hex")
        lines.append(f"{LLR_BASE + i * stride:010x} {llr_size} llr_{i}.hex")
        lines.append(f"{CIR_BASE + i * stride:010x} {cir_size} cir_{i}.hex")
        # scratch is not checked, it is kept for debugging a failing packet
        lines.append(f"{SCRATCH_BASE + i * stride:010x} {scratch_size} scratch_{i}.hex")
    return "\n".join(lines) + "\n"


def mode_params(mode):
    return {k: v for k, v in vars(mode).items() if k != "tables"}


def mode_from_params(params):
    mode = modes.Mode(**params)
    sweep_delay = mode.sweep_delay
    modes.build_tables(mode)
    mode.sweep_delay = sweep_delay
    return mode


def block_statistics(mode, bb, result):
    """Fields of the statistics records that the model gives, one entry per block.

    The CFO search runs again on the same resampled windows only to get the chosen grid index,
    which the packet result does not keep."""
    channels = [c for c in range(bb.shape[1]) if (result.chan_mask >> c) & 1]
    resampled = receiver.resample_job(mode, bb[:, channels],
                                      receiver.corrected_time(mode, result.t_pre, result.scale),
                                      result.scale)
    nulls, data = mode.null_bins(), mode.data_bins()
    span = mode.n + mode.lg
    index, offset, paths, noise, post_snr = [], [], [], [], []
    for blk in range(mode.nblk):
        refined, best = receiver.cfo_search(mode, resampled[blk * span:(blk + 1) * span], nulls)
        if abs(refined - result.cfo[blk]) > 1e-9:
            raise RuntimeError(f"block {blk}: the repeated CFO search chose {refined}, not {result.cfo[blk]}")
        index.append(best)
        offset.append(int(round(refined * 256)))
        count = np.zeros(8, dtype=int)
        log_noise = np.zeros(8)
        for i, channel in enumerate(channels):
            count[channel] = len(result.cir[blk][i][0])
            log_noise[channel] = np.log2(result.noise[blk][i])
        paths.append(count)
        noise.append(log_noise)
        h = result.h[blk][data]
        post_snr.append(float(np.sum(np.abs(h) ** 2 / result.noise[blk][None, :])))
    return {"cfo_index": np.array(index), "cfo_offset": np.array(offset), "paths": np.array(paths),
            "noise_log2": np.array(noise), "post_snr": np.array(post_snr)}


def save_expected(setup, out, extra=None):
    mode = setup.mode
    arrays, meta = {}, {"packets": [], "llr_gain": mode.llr_gain, "fb": mode.fb,
                         "packet_fb": mode.packet_fb, "core_hz": modes.CORE_HZ,
                         "mode": mode_params(mode)}
    if setup.modes:
        meta["modes"] = [mode_params(m) for m in setup.modes]
    for i, (r, clean) in enumerate(zip(setup.results, setup.clean_results)):
        meta["packets"].append({"status": r.status, "scale": float(r.scale), "t_pre": float(r.t_pre),
                                "t_post": float(r.t_post),
                                "plant_scale": float(setup.plants[i].paths[0].scale),
                                "post_snr_db": float(r.post_snr_db),
                                "job_t_pre": float(r.job_t_pre), "job_t_post": float(r.job_t_post),
                                "coarse_scale": float(r.coarse_scale), "refine": r.refine})
        if r.status != "ok":
            continue
        arrays[f"llr_{i}"] = r.llr
        arrays[f"llr_float_{i}"] = r.llr_float
        arrays[f"bits_{i}"] = setup.scene.packets[i].bits
        arrays[f"h_{i}"] = np.array(r.h)
        arrays[f"h_true_{i}"] = np.array(clean.y) / np.where(
            setup.scene.packets[i].symbols[:, :, None] == 0, 1, setup.scene.packets[i].symbols[:, :, None])
        own = setup.modes[i] if setup.modes else mode
        meta["packets"][-1]["packet_fb"] = own.packet_fb
        # OMP inputs and residual energies, for the stop comparison of omptrace.py
        pilot_ref = qpsk_pilot(own.pilot_symbols())
        arrays[f"omp_pilots_{i}"] = np.array([y[own.pilot_bins()] / pilot_ref[:, None] for y in r.y])
        arrays[f"omp_noise_{i}"] = np.array(r.noise)
        meta["packets"][-1]["omp_energy"] = r.omp_energy
        if own.stats_enable:
            for name, values in block_statistics(own, setup.bb, r).items():
                arrays[f"stats_{name}_{i}"] = values
        if own.snap_enable:
            data = own.data_bins()
            arrays[f"x_{i}"] = np.concatenate(r.equalized)
            arrays[f"tx_data_{i}"] = np.concatenate([setup.scene.packets[i].symbols[b][data]
                                                     for b in range(own.nblk)])
    if extra:
        meta.update(extra)
    np.savez_compressed(Path(out) / "expected.npz", **arrays)
    (Path(out) / "expected.json").write_text(json.dumps(meta, indent=1))


def standard_plants(mode, count, rng, scale=0.005, snr_db=15.0, paths=5):
    """Sparse channels with every path inside Lg - Lpc samples of the first."""
    guard_s = (mode.lg - mode.lpc - 1) / mode.bw
    result = []
    for _ in range(count):
        result.append(plant.default_plant(scale=scale, snr_db=snr_db, paths=paths, rng=rng, guard_s=guard_s))
    return result


def steady_plant(mode, rng, scale, snr_db=20.0, paths=4, spread_samples=7):
    """Paths that share one scale and do not fade, the later ones at 0.2 to 0.4 of the first and
    within spread_samples of it.

    At OSR 4 a guard sample is four positions of the detector, and its postamble alignment
    reaches paths 32 positions apart, so the default spread keeps both references on the first
    path. At N 8,192 a subcarrier is 5.9 to 11.7 Hz wide, and the Doppler spread of the standard
    plants would put the block far into its own ICI."""
    sample = 1 / mode.bw
    delays = np.concatenate([[0.0], np.sort(rng.uniform(0.1, 1.0, paths - 1)) * spread_samples])
    gains = np.concatenate([[1.0], rng.uniform(0.2, 0.4, paths - 1)])
    result = [plant.Path(delay=d * sample, gain=g * np.exp(2j * np.pi * rng.uniform()), scale=scale,
                         fading_hz=0.0, fading_depth=0.0) for d, g in zip(delays, gains)]
    return plant.Plant(paths=result, snr_db=np.full(8, snr_db))


def write_common(setup, out, regs, descriptors, capture=True):
    stimulus.write_adc_hex(Path(out) / "adc.hex", setup.scene.adc)
    host_config(setup, regs, descriptors, capture).save(Path(out) / "config.txt")
    (Path(out) / "grid.txt").write_text(f"{2 * setup.mode.cic_ratio}\n")
    (Path(out) / "dumps.txt").write_text(dump_list(setup, descriptors))


def load_regs():
    return RegisterMap()
