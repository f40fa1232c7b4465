#!/usr/bin/env python3
import os

# One BLAS thread: OMP's small products slow down badly when threads compete on a shared machine.
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import receiver  # noqa: E402
import refine  # noqa: E402
import scene  # noqa: E402
import setting  # noqa: E402
import toptest  # noqa: E402
from hostfile import ConfigFile  # noqa: E402


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed)
    mode = setting.test_mode()
    scale = setting.SCALE + rng.uniform(-2e-4, 2e-4)
    channel = toptest.standard_plants(mode, 1, rng, scale=scale, snr_db=setting.SNR_DB,
                                      paths=setting.PATHS)[0]
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))

    # span room of the planned layout, packet 0 below frame 0 and packet 1 above it
    starts = [refine.span_room(mode, receiver.corrected_time(
        mode, setting.planned_t_pre(mode, p, scale), scale)) for p in range(setting.PACKETS)]
    assert starts[0] < -setting.CLAIM_CLEARANCE, starts
    assert min(starts[1:]) > setting.CLAIM_CLEARANCE, starts
    skipped = sum(start < 0 for start in starts)

    extra = [("watch_job", 1), ("wait_cycles", setting.WAIT_CYCLES), ("final_config", "final.txt")]
    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, setting.PACKETS, setting.LEAD_FB,
                setting.GAP_FB, setting.TAIL_FB, setting.SNR_DB, extra)
    setup = toptest.Setup(mode, [channel] * setting.PACKETS)
    regs = toptest.load_regs()
    toptest.host_config(setup, regs, descriptors=setting.PACKETS).save(out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, setting.PACKETS))

    # passes skipped over the whole stream, read once both jobs are done
    final = ConfigFile(regs)
    final.expect(regs.offset("RefineNoPeak"), skipped)
    final.save(out / "final.txt")
    print(f"W_r {mode.refine_win}, sweep_delay {mode.sweep_delay:.2f}, planned span room "
          f"{starts}, REFINE_NO_PEAK expected {skipped} at the end")


if __name__ == "__main__":
    main()
