#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import receiver  # noqa: E402
import stimulus  # noqa: E402
import toptest  # noqa: E402
import transmitter  # noqa: E402

SCALE_TOLERANCE = 1e-4
BIT_ERROR_LIMIT = 0.01


def main():
    out = testscript.folder()
    scenario = dict(line.split() for line in (out / "scenario.txt").read_text().splitlines())
    scale, packets = float(scenario["scale"]), int(scenario["packets"])
    mode = toptest.e2e_mode()
    adc = stimulus.read_adc_hex(out / "adc.hex")
    lines = (out / "tx_bits.txt").read_text().split()
    bits = [np.array([int(c) for c in line]) for line in lines]
    symbols = []
    for packet_bits in bits:
        blocks = packet_bits.reshape(mode.nblk, mode.bits_per_block)
        symbols.append(np.array([transmitter.build_block_symbols(mode, b) for b in blocks]))
    _, results = receiver.receive(mode, adc, symbols)

    failed = 0
    if len(bits) != packets or len(results) != packets:
        print(f"{len(bits)} packets sent, {len(results)} found, {packets} expected")
        failed += 1
    for i, (r, sent) in enumerate(zip(results, bits)):
        if r.status != "ok":
            print(f"packet {i}: status {r.status}")
            failed += 1
            continue
        decided = (np.asarray(r.llr_float) < 0).astype(int)
        errors = int(np.sum(decided != sent))
        ok = abs(r.scale - scale) <= SCALE_TOLERANCE and errors <= BIT_ERROR_LIMIT * len(sent)
        print(f"packet {i}: scale {r.scale:+.6f} against {scale:+.6f}, {errors} of {len(sent)} "
              f"bits wrong, post-EQ SNR {r.post_snr_db:.1f} dB {'' if ok else 'FAIL'}")
        failed += not ok
    print("reference receiver agrees" if failed == 0 else "reference receiver check failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
