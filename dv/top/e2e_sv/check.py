#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import descriptor  # noqa: E402
import plant  # noqa: E402
import receiver  # noqa: E402
import scene  # noqa: E402
import setting  # noqa: E402
import stimulus  # noqa: E402
import toptest  # noqa: E402
import transmitter  # noqa: E402
from topcheck import Checker  # noqa: E402

MODEL_BIT_ERRORS = 0.01
# The fixed gain must leave the median reference LLR clear of rounding and of saturation, or
# the LLR comparison would pass on almost any device output.
MEDIAN_LLR = (8, 64)


def check_stream_times(checker, packets):
    """Device peak times keep one offset to the model's over the whole stream.

    The testbench does not pin the capture start against the first streamed frame, so only the
    spread of the offset is held. A frame lost or repeated in the link moves every later peak by
    a quarter sample, twice the limit of half an ADC frame."""
    limit = 1 / (4 * checker.mode.cic_ratio)
    offsets = []
    for index in range(packets):
        raw = descriptor.read_dump(checker.build / f"desc_{index}.hex")
        cpl = descriptor.unpack_completion(raw)
        for name in ("t_pre", "t_post"):
            device = (cpl[name] & ((1 << 56) - 1)) / 256
            model = checker.meta["packets"][index][f"job_{name}"]
            offsets.append((f"packet {index} {name}", device - model))
    values = [offset for _, offset in offsets]
    spread = max(values) - min(values)
    for tag, offset in offsets:
        checker.rows.append((tag, "time", f"{offset:+.4f} samples from the model",
                             f"{offset - values[0]:+.4f} from packet 0 t_pre"))
    if spread > limit:
        checker.fail(f"device peak times spread {spread:.4f} samples against the model, "
                     f"half an ADC frame is {limit}")


def read_bits(path, mode):
    packets = []
    for line in path.read_text().split():
        bits = np.array([int(c) for c in line])
        blocks = bits.reshape(mode.nblk, mode.bits_per_block)
        symbols = np.array([transmitter.build_block_symbols(mode, b) for b in blocks])
        packets.append(SimpleNamespace(bits=bits, symbols=symbols))
    return packets


def reference_run(out, mode, stream):
    """Reference receiver on the testbench's own noisy and noise-free samples."""
    adc = stimulus.read_adc_hex(out / "adc.hex")
    clean = stimulus.read_adc_hex(out / "adc_clean.hex")
    packets = read_bits(out / "tx_bits.txt", mode)
    paths = [plant.Path(delay=d, gain=g * np.exp(1j * phase), scale=a, fading_hz=f,
                        fading_depth=depth) for d, g, phase, a, f, depth in stream["path"]]
    channel = plant.Plant(paths=paths, snr_db=np.full(8, stream["snr_db"]))
    setup = toptest.Setup(mode, [channel] * len(packets))
    setup.scene = stimulus.Scenario(adc, packets, [], setup.plants, [mode] * len(packets))
    setup.bb, setup.results = receiver.receive(mode, adc, [p.symbols for p in packets])

    clean_bb = receiver.ddc(mode, clean)
    for r in setup.results:
        if r.status != "ok":
            setup.clean_results.append(None)
            continue
        setup.clean_results.append(receiver.process_packet(mode, clean_bb, r.t_pre, r.t_post,
                                                           r.chan_mask, scale=r.scale))
    return setup, len(adc), len(clean)


def main():
    out = Path(sys.argv[1])
    stream = scene.read(out / "scene.txt")
    expected_packets = int(stream["packets"])
    mode = setting.test_mode()
    setup, frames, clean_frames = reference_run(out, mode, stream)

    # stimulus and reference run
    problems = []
    if frames != clean_frames:
        problems.append(f"{frames} noisy and {clean_frames} noise-free ADC frames")
    if len(setup.scene.packets) != expected_packets:
        problems.append(f"{len(setup.scene.packets)} packets sent, {expected_packets} planned")
    if len(setup.results) != expected_packets:
        problems.append(f"the model found {len(setup.results)} packets of {expected_packets}")
    for i, (r, sent) in enumerate(zip(setup.results, setup.scene.packets)):
        if r.status != "ok":
            problems.append(f"packet {i}: model status {r.status}")
            continue
        errors = int(np.sum((r.llr_float < 0).astype(int) != sent.bits))
        median = float(np.median(np.abs(r.llr)))
        print(f"packet {i}: model scale {r.scale:+.6f}, post-EQ SNR {r.post_snr_db:.1f} dB, "
              f"{errors} of {len(sent.bits)} bits wrong, median |LLR| {median:.0f}")
        if errors > MODEL_BIT_ERRORS * len(sent.bits):
            problems.append(f"packet {i}: the model decodes {errors} bits wrong")
        if not MEDIAN_LLR[0] <= median <= MEDIAN_LLR[1]:
            problems.append(f"packet {i}: median reference LLR {median:.0f} outside {MEDIAN_LLR}")
    for text in problems:
        print("FAIL scenario: " + text)
    if problems:
        return 1

    toptest.save_expected(setup, out, {"expected_jobs": expected_packets})
    checker = Checker(out)
    for packet in range(expected_packets):
        checker.check_packet(packet, packet)
    check_stream_times(checker, expected_packets)
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
