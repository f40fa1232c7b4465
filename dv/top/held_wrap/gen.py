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
    scale = setting.SCALE + rng.uniform(-2e-4, 2e-4)
    channel = toptest.standard_plants(mode, 1, rng, scale=scale, snr_db=setting.SNR_DB,
                                      paths=setting.PATHS)[0]
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))

    # expected claim of the packet in baseband frames, from the stream layout
    t_pre = setting.LEAD_FB * (1 + scale)
    start, end = setting.claim(mode, t_pre, t_pre + mode.l_nom * (1 + scale), 1 + scale)
    wrap = start + (1 << setting.RING_LOG2)
    early = (end + wrap) // 2
    late = wrap + setting.POST_AFTER_WRAP
    assert early - end > 64 and wrap - early > 64, (start, end, wrap)
    frames_per_sample = 2 * mode.cic_ratio

    # No descriptor is posted at the start. The first follows once the writer has passed the
    # held job's claim, with the ring read out just before and well before that.
    desc_tail = toptest.load_regs().offset("DescTail")
    events = [("event", f"{early * frames_per_sample} dump {toptest.RING_BASE:x} "
                        f"{setting.FRAME_BYTES << setting.RING_LOG2} {setting.DUMP_EARLY}"),
              ("event", f"{late * frames_per_sample} dump {toptest.RING_BASE:x} "
                        f"{setting.FRAME_BYTES << setting.RING_LOG2} {setting.DUMP_LATE}"),
              ("event", f"{late * frames_per_sample} write {desc_tail:x} 1")]
    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, setting.PACKETS, setting.LEAD_FB,
                setting.GAP_FB, setting.TAIL_FB, setting.SNR_DB, events)
    setup = toptest.Setup(mode, [channel] * setting.PACKETS)
    toptest.host_config(setup, toptest.load_regs(), descriptors=0).save(out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, setting.PACKETS))
    print(f"claim near [{start}, {end}), writer at the claim near frame {wrap}, "
          f"ring read at {early} and {late}, descriptor posted at {late}")


if __name__ == "__main__":
    main()
