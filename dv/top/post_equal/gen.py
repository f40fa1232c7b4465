#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import scene  # noqa: E402
import setting  # noqa: E402
import toptest  # noqa: E402


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed)
    mode = setting.test_mode()
    channel = toptest.standard_plants(mode, 1, rng, scale=setting.SCALE + rng.uniform(-2e-4, 2e-4),
                                      snr_db=setting.SNR_DB, paths=setting.PATHS)[0]
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))

    # Packet 1 starts where packet 0's postamble would have, so packet 0 still has an interval
    # of the plant's scale if packet 1's preamble closes it.
    extra = [("missing_post", 0), ("gap_after", f"0 {mode.l_nom - mode.packet_fb}")]
    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, setting.PACKETS, setting.LEAD_FB,
                setting.GAP_FB, setting.TAIL_FB, setting.SNR_DB, extra)
    setup = toptest.Setup(mode, [channel] * setting.PACKETS)
    toptest.host_config(setup, toptest.load_regs(), descriptors=setting.PACKETS).save(
        out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, setting.PACKETS))
    for i, p in enumerate(channel.paths):
        print(f"path {i}: delay {p.delay * 1e6:6.1f} us, gain {abs(p.gain):.3f}, "
              f"scale {p.scale:+.6f}")


if __name__ == "__main__":
    main()
