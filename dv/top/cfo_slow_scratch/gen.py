#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import benchtest  # noqa: E402
import topscene  # noqa: E402
import toptest  # noqa: E402

CFO_SCRATCH_READ = 3
CFO_SCRATCH_WRITE = 4
# One CFO port is slow in each seed, from 150 to 600 cycles, against 2 to 20 cycles for every
# other ID (plusargs). A write's latency counts from its last W beat, a read's from its AR.
SLOW_PORT_OF_SEED = {1: ("write", CFO_SCRATCH_WRITE), 2: ("read", CFO_SCRATCH_READ)}
SLOW_CYCLES = (150, 600)
SNR_DB = 15.0


def test_mode():
    """N 128 at OSR 2 and R 2, one block, eight hydrophones and a CFO grid of one candidate."""
    return topscene.sv_mode(nblk=1, n=128, lg=16, lpc=4, pilot_dp=2, cfo_count=1, cfo_start=0,
                            stats_enable=True)


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 1900)
    mode = test_mode()
    assert not mode.rule_violations(), mode.rule_violations()
    direction, port = SLOW_PORT_OF_SEED.get(seed, SLOW_PORT_OF_SEED[1 + seed % 2])
    plants = toptest.standard_plants(mode, 1, rng, scale=0.004 + rng.uniform(-2e-4, 2e-4),
                                     snr_db=SNR_DB)
    extra = [("latency", f"{direction} {port} {SLOW_CYCLES[0]} {SLOW_CYCLES[1]}")]
    benchtest.write(out, rng, toptest.Setup(mode, plants), 1, extra=extra)
    print(f"slow {direction} responses on ID {port}, {SLOW_CYCLES[0]} to {SLOW_CYCLES[1]} cycles")


if __name__ == "__main__":
    main()
