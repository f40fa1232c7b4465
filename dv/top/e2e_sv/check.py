#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import benchtest  # noqa: E402
import descriptor  # noqa: E402
import receiver  # noqa: E402
import scene  # noqa: E402
import setting  # noqa: E402
import stimulus  # noqa: E402
import toptest  # noqa: E402
from topcheck import Checker  # noqa: E402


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


def reference_run(out, mode, stream):
    """Reference receiver on the testbench's own noisy and noise-free samples."""
    bench = benchtest.read_stream(out, stream, mode=mode)
    packets = bench.packets
    setup = toptest.Setup(mode, [bench.plant] * len(packets))
    setup.scene = stimulus.Scenario(bench.adc, packets, [], setup.plants, [mode] * len(packets))
    setup.bb, setup.results = receiver.receive(mode, bench.adc, [p.symbols for p in packets])
    clean_bb = receiver.ddc(mode, bench.clean)
    setup.clean_results = [benchtest.clean_run(mode, clean_bb, r) for r in setup.results]
    return setup, len(bench.adc), len(bench.clean)


def main():
    out = testscript.folder()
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
    problems += benchtest.decoded(setup)
    if benchtest.report(problems):
        return 1

    toptest.save_expected(setup, out, {"expected_jobs": expected_packets})
    checker = Checker(out)
    for packet in range(expected_packets):
        checker.check_packet(packet, packet)
    check_stream_times(checker, expected_packets)
    return checker.verdict()


if __name__ == "__main__":
    sys.exit(main())
