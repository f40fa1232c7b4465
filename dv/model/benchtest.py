"""Scene, host files and reference run of the top-level tests on the shared bench."""
import json
from pathlib import Path
from types import SimpleNamespace

import numpy as np

import mode as modes
import plant
import receiver
import scene
import stimulus
import toptest
import transmitter
from topcheck import Checker

# The fixed gain must leave the median reference LLR clear of rounding and of saturation, or the
# LLR comparison would pass on almost any device output.
MEDIAN_LLR = (8, 64)
MODEL_BIT_ERRORS = 0.01


def tail_fb(mode):
    """Silence after the last packet, as long as the reference scenarios leave it."""
    return int(np.ceil(mode.post_len + mode.post_margin + 0.02 * mode.l_nom + 600))


def write(out, rng, setup, packets, lead_fb=400, gap_fb=96, tail=None, pinned=True,
          descriptors=None, extra=()):
    """scene.txt, config.txt, grid.txt and dumps.txt for the bench.

    The bench has one plant for the whole stream, the first of setup.plants. With pinned set the
    configuration leaves capture off and the bench starts it on the grid of grid.txt."""
    out = Path(out)
    channel = setup.plants[0]
    descriptors = descriptors or packets
    last = setup.modes[-1] if setup.modes else setup.mode
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))
    keys = list(extra) + ([("pinned", 1)] if pinned else [])
    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, packets, lead_fb, gap_fb,
                tail_fb(last) if tail is None else tail, float(channel.snr_db[0]), keys)
    regs = toptest.load_regs()
    toptest.host_config(setup, regs, descriptors=descriptors, capture=not pinned).save(
        out / "config.txt")
    (out / "grid.txt").write_text(f"{2 * setup.mode.cic_ratio}\n")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, descriptors))
    every = setup.modes or [setup.mode]
    (out / "modes.json").write_text(json.dumps([toptest.mode_params(m) for m in every], indent=1))
    print_paths(channel)
    return regs


def write_largest(out, seed, osr):
    """One packet of toptest.largest_mode on a steady plant near +0.4%, with 4 M cycles allowed
    after the stream for the job."""
    rng = np.random.default_rng(seed + 1300)
    mode = toptest.largest_mode(osr)
    mode.llr_gain = 20 / 256
    plants = [toptest.steady_plant(mode, rng, 0.004 + rng.uniform(-2e-4, 2e-4))]
    write(out, rng, toptest.Setup(mode, plants), 1, lead_fb=100, extra=[("wait_cycles", 4_000_000)])
    print(f"pilots {mode.pilot_count}, S_max {mode.s_max}, packet {mode.packet_fb} fb samples, "
          f"air time {mode.packet_fb / mode.fb * modes.CORE_HZ:.0f} cycles")


def print_paths(channel):
    for i, p in enumerate(channel.paths):
        print(f"path {i}: delay {p.delay * 1e6:6.1f} us, gain {abs(p.gain):.3f}, "
              f"scale {p.scale:+.6f}, fading {p.fading_hz:.1f} Hz depth {p.fading_depth:.2f}")


def load(out):
    """The setup of gen.py without its plants, which the reference run takes from scene.txt.

    Every table is built again from the mode, so a mode that borrows another's tables must put
    them back itself."""
    modes = [toptest.mode_from_params(p) for p in json.loads((Path(out) / "modes.json").read_text())]
    return toptest.Setup(modes[0], [], modes=modes if len(modes) > 1 else None)


def stream_frame(setup, lead_fb, fb_offset):
    """ADC frame of the bench stream at which packet 0 is fb_offset samples in."""
    return (lead_fb + fb_offset) * 2 * setup.mode.cic_ratio


def read_packets(path, modes):
    """Bits of each packet from tx_bits.txt, with the block symbols they map to."""
    packets = []
    for line, mode in zip(Path(path).read_text().split(), modes):
        bits = np.array([int(c) for c in line])
        if len(bits) != mode.nblk * mode.bits_per_block:
            raise RuntimeError(f"{len(bits)} bits in a packet of {mode.nblk * mode.bits_per_block}")
        blocks = bits.reshape(mode.nblk, mode.bits_per_block)
        symbols = np.array([transmitter.build_block_symbols(mode, b) for b in blocks])
        packets.append(SimpleNamespace(bits=bits, symbols=symbols))
    return packets


def scene_plant(setting):
    paths = [plant.Path(delay=d, gain=g * np.exp(1j * phase), scale=a, fading_hz=f,
                        fading_depth=depth) for d, g, phase, a, f, depth in setting["path"]]
    return plant.Plant(paths=paths, snr_db=np.full(8, setting["snr_db"]))


def read_stream(out, setting, modes=None, mode=None):
    """The bench's noisy and noise-free ADC frames, the packets it sent and its plant.

    Packets take their modes from the list modes, or all take mode."""
    out = Path(out)
    if modes is None:
        modes = [mode] * len((out / "tx_bits.txt").read_text().split())
    return SimpleNamespace(adc=stimulus.read_adc_hex(out / "adc.hex"),
                           clean=stimulus.read_adc_hex(out / "adc_clean.hex"),
                           packets=read_packets(out / "tx_bits.txt", modes),
                           plant=scene_plant(setting))


def clean_run(mode, clean_bb, result):
    if result.status != "ok":
        return None
    return receiver.process_packet(mode, clean_bb, result.t_pre, result.t_post, result.chan_mask,
                                   scale=result.scale)


def reference(out, setup, chan_mask=None):
    """Reference receiver on the bench's own noisy and noise-free samples and bits.

    Fills setup and returns the problems of the scenario itself, which make the device checks
    meaningless when there are any."""
    out = Path(out)
    setting = scene.read(out / "scene.txt")
    count = int(setting["packets"])
    modes = setup.modes or [setup.mode] * count
    stream = read_stream(out, setting, modes)
    adc, clean, packets = stream.adc, stream.clean, stream.packets
    setup.plants = [stream.plant] * count
    setup.scene = stimulus.Scenario(adc, packets, [], setup.plants, modes)
    problems = []
    if len(adc) != len(clean):
        problems.append(f"{len(adc)} noisy and {len(clean)} noise-free ADC frames")
    if len(packets) != count:
        problems.append(f"{len(packets)} packets sent, {count} planned")
        return problems

    # every packet in one mode
    if not setup.modes:
        symbols = [p.symbols for p in packets]
        setup.bb, setup.results = receiver.receive(setup.mode, adc, symbols, chan_mask=chan_mask)
        clean_bb = receiver.ddc(setup.mode, clean)
        setup.clean_results = [clean_run(setup.mode, clean_bb, r) for r in setup.results]
        if len(setup.results) != count:
            problems.append(f"the model found {len(setup.results)} packets of {count}")
        return problems

    # a mode per packet on one capture chain, each searched after the last
    setup.bb = receiver.ddc(modes[0], adc)
    clean_bb = receiver.ddc(modes[0], clean)
    setup.results, setup.clean_results = [], []
    start = 0
    for i, mode in enumerate(modes):
        found = [d for d in receiver.detect(mode, setup.bb[start:]) if d.status == "ok"]
        if not found:
            problems.append(f"the model found no packet {i} in its mode")
            return problems
        t_pre, t_post = found[0].t_pre + start, found[0].t_post + start
        result = receiver.process_packet(mode, setup.bb, t_pre, t_post, mode.hydro_mask,
                                         packets[i].symbols)
        setup.results.append(result)
        setup.clean_results.append(clean_run(mode, clean_bb, result))
        start = int(np.ceil(t_post)) + mode.post_len
    return problems


def decoded(setup, expect_ok=None):
    """Bit errors and median LLR of every packet the model decoded, as scenario problems."""
    problems = []
    modes = setup.modes or [setup.mode] * len(setup.results)
    for i, (r, sent, mode) in enumerate(zip(setup.results, setup.scene.packets, modes)):
        if expect_ok is not None and i not in expect_ok:
            continue
        if r.status != "ok":
            problems.append(f"packet {i}: model status {r.status}")
            continue
        errors = int(np.sum((r.llr_float < 0).astype(int) != sent.bits))
        median = float(np.median(np.abs(r.llr)))
        print(f"packet {i}: model scale {r.scale:+.6f}, post-EQ SNR {r.post_snr_db:.1f} dB, "
              f"{errors} of {len(sent.bits)} bits wrong, median |LLR| {median:.0f} "
              f"at gain {mode.llr_gain * 256:.0f}/256")
        if errors > MODEL_BIT_ERRORS * len(sent.bits):
            problems.append(f"packet {i}: the model decodes {errors} bits wrong")
        if not MEDIAN_LLR[0] <= median <= MEDIAN_LLR[1]:
            problems.append(f"packet {i}: median reference LLR {median:.0f} outside {MEDIAN_LLR}")
    return problems


def report(problems):
    for text in problems:
        print("FAIL scenario: " + text)
    return 1 if problems else 0


def checker(out, expected_jobs, setup=None, chan_mask=None, expect_ok=None, extra=None,
            scenario=None):
    """Reference run and expected values, then a Checker on the dumps.

    Returns None when the scenario itself is broken. scenario(setup) may return further
    problems of the scenario."""
    out = Path(out)
    setup = setup or load(out)
    problems = reference(out, setup, chan_mask=chan_mask)
    problems += decoded(setup, expect_ok)
    if scenario:
        problems += scenario(setup)
    if report(problems):
        return None
    toptest.save_expected(setup, out, {"expected_jobs": expected_jobs, **(extra or {})})
    return Checker(out)


def check_packets(out, packets, times=False, **options):
    """checker(), then every packet against the descriptor of its own index, and their peak
    times when times is set. A chan_mask among the options is also expected in every
    completion. Returns the exit status."""
    device = checker(out, packets, **options)
    if device is None:
        return 1
    for packet in range(packets):
        device.check_packet(packet, packet, chan_mask=options.get("chan_mask"))
    if times:
        device.check_times([(packet, packet) for packet in range(packets)])
    return device.verdict()
