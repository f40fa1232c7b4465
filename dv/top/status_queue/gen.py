#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE.parent / "status_errors"))

import scene  # noqa: E402
import status_mode  # noqa: E402
import toptest  # noqa: E402

RING_LOG2 = 12
PACKETS = 6
# Packets 0 to 2 fill the ring with their claims, and its end reaches the claim of packet 0
# while packet 3 is open. Packet 4 closes with four jobs held. Packet 5 comes once the posted
# jobs have let the ring go.
GAP_FB = 280
GAP_AFTER_4 = 1500
POST_AFTER_FB = 250       # after packet 4's end, descriptors are posted
DESC_COUNT = 8
POSTED = 5                # packets 0, 1, 2, 3 and 5
JOBS = 5
SLOTS = {0: 0, 1: 1, 2: 2, 3: 3, 5: 4}   # packet to descriptor


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed + 900)
    mode = status_mode.test_mode(ring_log2=RING_LOG2)
    regs = toptest.load_regs()
    channel = toptest.standard_plants(mode, 1, rng, scale=0.005 + rng.uniform(-2e-4, 2e-4),
                                      snr_db=status_mode.SNR_DB, paths=status_mode.PATHS)[0]
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))

    # STATUS, DESC_HEAD and JOB_STATUS are logged just before the descriptors are posted
    gaps = [GAP_FB] * PACKETS
    gaps[4] = GAP_AFTER_4
    post = (status_mode.packet_start(mode, 4, gaps) + mode.packet_fb + POST_AFTER_FB) \
        * status_mode.frames_per_fb(mode)
    extra = [("jobs", JOBS), ("gap_after", f"4 {GAP_AFTER_4}")]
    for reg in ("Status", "DescHead", "JobStatus"):
        extra.append(("event", f"{post} read {regs.offset(reg):x}"))
    extra.append(("event", f"{post} write {regs.offset('DescTail'):x} "
                           f"{regs.pack('DescTail', Index=POSTED):x}"))
    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, PACKETS, status_mode.LEAD_FB,
                GAP_FB, status_mode.TAIL_FB, status_mode.SNR_DB, extra)

    setup = toptest.Setup(mode, [channel] * PACKETS)
    cfg = toptest.host_config(setup, regs, descriptors=0, capture=False)
    status_mode.descriptor_ring(cfg, setup, DESC_COUNT, 0)
    cfg.save(out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, POSTED))


if __name__ == "__main__":
    main()
