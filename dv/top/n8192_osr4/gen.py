#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import benchtest  # noqa: E402
import mode as modes  # noqa: E402
import plant  # noqa: E402
import receiver  # noqa: E402
import toptest  # noqa: E402

LLR_GAIN = 20 / 256
SNR_DB = 20.0
PATHS = 4
# At OSR 4 a guard sample is four positions of the detector, and its postamble alignment reaches
# paths 32 positions apart, so the paths stay within 7 samples of the first.
SPREAD_SAMPLES = 7


def steady_plant(mode, rng, scale):
    """Paths that share one scale and do not fade, the later ones weak. A subcarrier is 5.9 Hz
    wide here, so the Doppler spread of the standard plants puts the block far into its own ICI,
    and with one hydrophone a deep notch has nothing to fill it."""
    sample = 1 / mode.bw
    delays = np.concatenate([[0.0], np.sort(rng.uniform(0.1, 1.0, PATHS - 1)) * SPREAD_SAMPLES])
    gains = np.concatenate([[1.0], rng.uniform(0.2, 0.4, PATHS - 1)])
    paths = [plant.Path(delay=d * sample, gain=g * np.exp(2j * np.pi * rng.uniform()), scale=scale,
                        fading_hz=0.0, fading_depth=0.0) for d, g in zip(delays, gains)]
    return plant.Plant(paths=paths, snr_db=np.full(8, SNR_DB))


def largest_mode():
    """N 8,192 at OSR 4 and R 1 (B 48 kHz), one hydrophone and one block.

    A pilot spacing of 128 gives the fewest pilots the rules allow once the band edges are null.
    Shorter references than 256 let the OFDM block cross the threshold inside the postamble
    window in the model, because at OSR 4 the sweep holds few independent samples."""
    mode = modes.Mode(fc_hz=60e3, cic_ratio=1, osr=4, n=8192, lg=16, lpc=4, nblk=1,
                      edge_nulls=1024, pilot_dp=128, omp_o=2, modulation="qpsk", pre_len=256,
                      post_len=256, ring_log2=17, hydro_mask=0x01, det_mask=0x01)
    mode.s_max = min(32, mode.pilot_count // 4)
    modes.build_tables(mode)
    mode.sweep_delay = receiver.sweep_delay(mode)
    return mode


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed + 1300)
    mode = largest_mode()
    broken = mode.rule_violations()
    if broken:
        raise SystemExit(f"the mode breaks the range rules: {broken}")
    mode.llr_gain = LLR_GAIN
    plants = [steady_plant(mode, rng, 0.004 + rng.uniform(-2e-4, 2e-4))]
    benchtest.write(out, rng, toptest.Setup(mode, plants), 1, lead_fb=100,
                    extra=[("wait_cycles", 4_000_000)])
    print(f"pilots {mode.pilot_count}, S_max {mode.s_max}, packet {mode.packet_fb} fb samples, "
          f"air time {mode.packet_fb / mode.fb * modes.CORE_HZ:.0f} cycles")


if __name__ == "__main__":
    main()
