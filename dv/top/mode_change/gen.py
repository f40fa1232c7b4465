#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import mode as modes  # noqa: E402
import receiver       # noqa: E402
import toptest        # noqa: E402


def second_mode():
    """Same capture chain and resampler as the first mode, everything else changed."""
    mode = modes.Mode(fc_hz=60.5e3, cic_ratio=2, osr=2, n=512, lg=24, lpc=6, nblk=2, edge_nulls=32,
                      pilot_dp=2, omp_o=1, modulation="qpsk", pre_len=256, post_len=256, s_max=16)
    assert not mode.rule_violations()
    modes.build_tables(mode)
    mode.sweep_delay = receiver.sweep_delay(mode)
    return mode


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed + 500)
    first, second = toptest.e2e_mode(), second_mode()
    second.tables["rs_proto"] = first.tables["rs_proto"]
    second.tables["fir"] = first.tables["fir"]
    plants = toptest.standard_plants(second, 2, rng, scale=0.004)
    setup = toptest.Setup(first, plants, modes=[first, second])
    toptest.run_model_modes(setup, seed + 500)

    regs = toptest.load_regs()
    toptest.write_common(setup, out, regs, descriptors=2, capture=False)
    toptest.mode_change_config(regs, second, bank=1 - toptest.HOST_BANK).save(out / "config_next.txt")
    toptest.save_expected(setup, out, {"expected_jobs": 2})
    (out / "jobs.txt").write_text("2\n")
    (out / "change.txt").write_text(f"{toptest.frame_of(setup, 0, first.pre_len + 64)}\n")
    for i, r in enumerate(setup.results):
        print(f"packet {i}: {r.status}, scale {r.scale:+.6f}, post-EQ SNR {r.post_snr_db:.1f} dB")


if __name__ == "__main__":
    main()
