#!/usr/bin/env python3
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import toptest  # noqa: E402
import transmitter  # noqa: E402

# The reference model's upsampler has a gain of OSR (resample_poly scales the given taps by the
# factor once more), so its packet is OSR times the testbench's unit-gain one.
TOLERANCE = 1e-9


class GivenBits:
    def __init__(self, bits):
        self.bits = bits

    def integers(self, low, high, size):
        assert (low, high, size) == (0, 2, len(self.bits)), "bit count differs from the mode's"
        return self.bits


def main():
    out = Path(sys.argv[1])
    params = json.loads((out / "modes.json").read_text())
    failed = 0
    for index, fields in enumerate(params):
        mode = toptest.mode_from_params(fields)
        line = (out / f"bits_{index}.txt").read_text().split()[0]
        bits = np.array([int(c) for c in line])
        rows = np.loadtxt(out / f"baseband_{index}.txt")
        testbench = rows[:, 0] + 1j * rows[:, 1]
        packet = transmitter.transmit(mode, GivenBits(bits))
        model = packet.baseband / mode.osr
        if len(model) != len(testbench):
            print(f"mode {index}: {len(testbench)} samples, the model has {len(model)}")
            failed += 1
            continue
        rms = np.sqrt(np.mean(np.abs(model) ** 2))
        error = np.max(np.abs(model - testbench)) / rms
        ok = error <= TOLERANCE
        print(f"mode {index} ({mode.modulation}, {'CP' if mode.cp_mode else 'ZP'}, N {mode.n}, "
              f"OSR {mode.osr}): {len(bits)} bits, largest difference {error:.2e} of the rms "
              f"{'' if ok else 'FAIL'}")
        failed += not ok
    print("cross-check passed" if failed == 0 else f"cross-check failed on {failed} modes")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
