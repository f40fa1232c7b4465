"""Reference runs and device checks for the tests on the shared SystemVerilog bench."""
from types import SimpleNamespace

import numpy as np

import benchtest
import descriptor
import mode as modes
import receiver
import scene
import stimulus
import toptest
from topcheck import Checker

STATUS_NO_POSTAMBLE = 1

# bit positions of irq_bit_e
IRQ_JOB_DONE = 0
IRQ_NO_DESC = 1
IRQ_OVERRUN = 2
IRQ_NO_POST = 8
IRQ_JOB_ERROR = 10

# STATUS fields
STATUS_JOB_ACTIVE = 2
STATUS_CLAIMS_HELD = 4

TIME_MASK = (1 << 56) - 1


# MODES
def sv_mode(nblk=2, llr_gain=13 / 256, **fields):
    """The e2e_sv mode (N 256, OSR 2, R 2, ZP, Lg 32, QPSK) with fields overridden."""
    options = dict(fc_hz=60.5e3, cic_ratio=2, osr=2, n=256, lg=32, lpc=8, nblk=nblk, pilot_dp=4,
                   omp_o=2, modulation="qpsk", pre_len=128, post_len=128)
    options.update(fields)
    mode = modes.Mode(**options)
    mode.s_max = min(32, mode.pilot_count // 4)
    modes.build_tables(mode)
    if mode.reference != "hfm":
        mode.sweep_delay = receiver.sweep_delay(mode)
    mode.llr_gain = llr_gain
    return mode


def pn_reference(length, seed):
    """QPSK pseudo-noise at full 8-bit scale. It has no sweep bias, so sweep_delay is zero."""
    rng = np.random.default_rng(seed)
    phases = rng.integers(0, 4, length)
    return modes.quantize_reference(np.exp(1j * np.pi / 4 * (2 * phases + 1)))


def use_pn(mode, pre_seed=0x5EED01, post_seed=0x5EED02):
    mode.tables["pre"] = pn_reference(mode.pre_len, pre_seed)
    mode.tables["post"] = pn_reference(mode.post_len, post_seed)
    mode.sweep_delay = 0.0
    return mode


def window_half(mode):
    """Half width of the detector's postamble window around L_nom, d + m."""
    return mode.l_nom * 10486 // 2 ** 20 + 1 + mode.post_margin


# STREAM
def stream_seeds(rng):
    """Seeds of the bench's transmitter and plant."""
    return tuple(int(s) for s in rng.integers(1, 2 ** 31, 2))


def draw_channel(mode, rng, setting, scale):
    """One plant of the test's path count and SNR for the whole stream, and the bench's seeds."""
    channel = toptest.standard_plants(mode, 1, rng, scale=scale, snr_db=setting.SNR_DB,
                                      paths=setting.PATHS)[0]
    return channel, stream_seeds(rng)


def draw_stream(seed, setting, scale=None):
    """The test's mode and one plant within 2e-4 of the scale (the test's SCALE by default),
    with the random generator that drew them and the bench's seeds."""
    rng = np.random.default_rng(seed)
    mode = setting.test_mode()
    scale = (setting.SCALE if scale is None else scale) + rng.uniform(-2e-4, 2e-4)
    channel, seeds = draw_channel(mode, rng, setting, scale)
    return SimpleNamespace(rng=rng, mode=mode, scale=scale, channel=channel, seeds=seeds)


def write_stream(out, setting, mode, channel, seeds, packets, extra=(), descriptors=None):
    """scene.txt, config.txt and dumps.txt of packets laid out by the test's setting.

    The bench plant is one channel over the whole stream, so every packet shares it. Returns the
    register map of the configuration."""
    scene.write(out / "scene.txt", *seeds, channel, packets, setting.LEAD_FB, setting.GAP_FB,
                setting.TAIL_FB, setting.SNR_DB, extra)
    setup = toptest.Setup(mode, [channel] * packets)
    regs = toptest.load_regs()
    descriptors = packets if descriptors is None else descriptors
    toptest.host_config(setup, regs, descriptors=descriptors).save(out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, packets))
    return regs


# REFERENCE RUN
def receive(mode, bb, packets):
    """receiver.receive on baseband, with a preamble inside a closed window still found."""
    results = []
    for i, det in enumerate(receiver.detect(mode, bb, window_preambles=True)):
        if det.status != "ok":
            results.append(receiver.PacketResult(det.t_pre, det.t_post, 0.0, det.status,
                                                 mode.hydro_mask))
            continue
        symbols = packets[i].symbols if i < len(packets) else None
        results.append(receiver.refined_packet(mode, bb, det, mode.hydro_mask, symbols))
    return results


def reference_run(out, mode, setting):
    """The model on the bench's noisy and noise-free captures and its transmitted bits.

    Result i belongs to detection i, which need not be transmitted packet i, so the bits of
    a result are matched by the caller."""
    stream = benchtest.read_stream(out, setting, mode=mode)
    packets = stream.packets
    bb = receiver.ddc(mode, stream.adc)
    results = receive(mode, bb, packets)
    setup = toptest.Setup(mode, [stream.plant] * max(len(results), 1))
    setup.scene = stimulus.Scenario(stream.adc, packets, [], setup.plants, [mode] * len(packets))
    setup.bb, setup.results = bb, results
    clean_bb = receiver.ddc(mode, stream.clean)
    setup.clean_results = [benchtest.clean_run(mode, clean_bb, r) for r in results]
    return setup, len(stream.adc) == len(stream.clean)


def model_quality(result, bits, median_range=benchtest.MEDIAN_LLR,
                  error_limit=benchtest.MODEL_BIT_ERRORS):
    """Problems that make a packet useless as a reference: bit errors and a badly set gain."""
    problems = []
    errors = int(np.sum((result.llr_float < 0).astype(int) != bits))
    median = float(np.median(np.abs(result.llr)))
    print(f"model: scale {result.scale:+.6f} (coarse {result.coarse_scale:+.6f}), "
          f"post-EQ SNR {result.post_snr_db:.1f} dB, {errors} of {len(bits)} bits wrong, "
          f"median |LLR| {median:.0f}")
    if errors > error_limit * len(bits):
        problems.append(f"the model decodes {errors} bits wrong")
    if not median_range[0] <= median <= median_range[1]:
        problems.append(f"median reference LLR {median:.0f} outside {median_range}")
    return problems


# BENCH OUTPUTS
def read_irq(out):
    values = {}
    for line in (out / "irq.txt").read_text().splitlines():
        key, *fields = line.split()
        if key in ("irq_causes", "status"):
            values[key] = int(fields[0], 16)
    if set(values) != {"irq_causes", "status"}:
        raise RuntimeError(f"irq.txt holds {sorted(values)}, not the causes and STATUS")
    return values


def read_events(out):
    """One row per played event: kind, planned frame, frame, cycle, COMMIT_PTR_LO, STATUS,
    interrupt causes so far and the value read."""
    rows = []
    for line in (out / "events.txt").read_text().splitlines():
        kind, planned, frame, cycle, commit, status, causes, value = line.split()
        rows.append(SimpleNamespace(kind=kind, planned=int(planned), frame=int(frame),
                                    cycle=int(cycle), commit=int(commit, 16),
                                    status=int(status, 16), causes=int(causes, 16),
                                    value=int(value, 16)))
    return rows


def completion(checker, slot):
    return descriptor.unpack_completion(descriptor.read_dump(checker.build / f"desc_{slot}.hex"))


def check_written_back(checker, slots):
    """Fails for every descriptor without a completion, whose write-back time would be zero."""
    missing = [slot for slot in slots if completion(checker, slot)["done_cycle"] == 0]
    for slot in missing:
        checker.fail(f"descriptor {slot} has no completion written back")
    return not missing


# DEVICE CHECKS
def check_no_postamble(checker, slot, tag, model_t_pre=None):
    """A NO_POSTAMBLE job: its status, no block, no output and a zero ratio. Its preamble time
    is only reported, against the model's detector time when given."""
    cpl = completion(checker, slot)
    t_pre = (cpl["t_pre"] & TIME_MASK) / 256
    if model_t_pre is not None:
        checker.rows.append((tag, "t_pre", f"{t_pre:.4f}", f"{t_pre - model_t_pre:+.4f} samples "
                             f"from the model's preamble peak, not checked"))
    checker.rows.append((tag, "completion", f"status {cpl['status']} blocks {cpl['blocks']}",
                         f"LLR bytes {cpl['llr_bytes']} CIR bytes {cpl['cir_bytes']} "
                         f"ratio {cpl['ratio']:#x}"))
    if cpl["status"] != STATUS_NO_POSTAMBLE:
        checker.fail(f"{tag}: completion status {cpl['status']}, expected NO_POSTAMBLE")
    for name in ("blocks", "llr_count", "llr_bytes", "cir_bytes", "stats_bytes", "snap_bytes",
                 "ratio", "t_post"):
        if cpl[name] != 0:
            checker.fail(f"{tag}: completion field {name} is {cpl[name]}, expected 0")
    for name in ("llr", "cir"):
        if any(descriptor.read_dump(checker.build / f"{name}_{slot}.hex")):
            checker.fail(f"{tag}: the {name.upper()} buffer of descriptor {slot} was written")


def check_irq(checker, causes, wanted, tag="interrupt"):
    names = {IRQ_JOB_DONE: "JobDone", IRQ_NO_DESC: "NoDesc", IRQ_OVERRUN: "Overrun",
             IRQ_NO_POST: "NoPost", IRQ_JOB_ERROR: "JobError"}
    seen = [names.get(b, str(b)) for b in range(11) if (causes >> b) & 1]
    checker.rows.append((tag, "causes", f"{causes:03x}", " ".join(seen)))
    for bit, expected in wanted.items():
        if bool((causes >> bit) & 1) != expected:
            checker.fail(f"{tag}: cause {names.get(bit, bit)} {'not ' if expected else ''}seen")


def check_time_offsets(checker, pairs, limit):
    """Device times against the model's (job record times) at one common offset.

    pairs holds (tag, descriptor slot, field, model time). The capture start is not pinned, so
    the offset itself is free and only its spread is held."""
    offsets = []
    for tag, slot, name, model_time in pairs:
        device = (completion(checker, slot)[name] & TIME_MASK) / 256
        offsets.append((tag, device - model_time))
    values = [v for _, v in offsets]
    for tag, offset in offsets:
        checker.rows.append((tag, "time", f"{offset:+.4f} samples from the model",
                             f"{offset - values[0]:+.4f} from the first"))
    spread = max(values) - min(values)
    if spread > limit:
        checker.fail(f"device times spread {spread:.4f} samples against the model, limit {limit}")
    return values[0]


# MISSING POSTAMBLE
def write_missing_post(out, seed, setting, next_start):
    """Two packets on one plant, packet 0 without its postamble and packet 1 starting
    next_start(mode, rng) fb samples after packet 0."""
    stream = draw_stream(seed, setting)
    mode = stream.mode
    start = next_start(mode, stream.rng)

    # Packet 0 keeps no postamble, so packet 1 may start inside its slot.
    extra = [("missing_post", 0), ("gap_after", f"0 {start - mode.packet_fb}")]
    write_stream(out, setting, mode, stream.channel, stream.seeds, setting.PACKETS, extra)
    print(f"packet 1 starts {start} fb samples after packet 0, L_nom {mode.l_nom}, "
          f"window +-{window_half(mode)}")
    benchtest.print_paths(stream.channel)


def missing_post_checker(out, mode, decoded, describe, timed_out_tag, timed_out_t_pre=False):
    """Model and device checks of the two packets of write_missing_post, of which packet decoded
    decodes and the other times out. describe(setup) prints how the model found them. With
    timed_out_t_pre, the timed-out job's t_pre is held to the model's detector time as well.

    Returns the checker, or None when the scenario itself is broken."""
    timed_out = 1 - decoded
    setup, same_length = reference_run(out, mode, scene.read(out / "scene.txt"))
    problems = [] if same_length else ["noisy and noise-free captures differ in length"]
    statuses = [r.status for r in setup.results]
    expected = ["no_postamble" if i == timed_out else "ok" for i in range(2)]
    print(f"model: {len(statuses)} packets, {statuses}")
    if statuses != expected:
        problems.append(f"model packets {statuses}, expected {' then '.join(expected)}")
    else:
        describe(setup)
        problems += model_quality(setup.results[decoded], setup.scene.packets[decoded].bits)
    if benchtest.report(problems):
        return None

    # The plant scale of a result is read from the plant list, which is one channel here.
    toptest.save_expected(setup, out, {"expected_jobs": 2})
    checker = Checker(out)
    model = setup.results
    for slot in range(2):
        if slot == timed_out:
            check_no_postamble(checker, slot, timed_out_tag, model[slot].t_pre)
        else:
            checker.check_packet(slot, slot)
    irq = read_irq(out)
    check_irq(checker, irq["irq_causes"],
              {IRQ_JOB_DONE: True, IRQ_NO_POST: True, IRQ_JOB_ERROR: True, IRQ_NO_DESC: False,
               IRQ_OVERRUN: False})
    if (irq["status"] >> STATUS_CLAIMS_HELD) & 1:
        checker.fail(f"a claim is still held after both jobs, STATUS {irq['status']:08x}")

    # peak times on one offset to the model, within half an ADC frame
    times = [
        (f"packet {decoded} t_pre", decoded, "t_pre", model[decoded].job_t_pre),
        (f"packet {decoded} t_post", decoded, "t_post", model[decoded].job_t_post),
    ]
    # A NO_POSTAMBLE job reports the detector's preamble time without sweep-bias correction.
    if timed_out_t_pre:
        times.append((f"packet {timed_out} t_pre", timed_out, "t_pre", model[timed_out].t_pre))
    check_time_offsets(checker, times, 1 / (4 * mode.cic_ratio))
    return checker
