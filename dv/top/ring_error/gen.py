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

PACKETS = 3
DESC_COUNT = 8
GAP_FB = 300
# The ring burst of frames 640 to 647 lies in the block of packet 0 for any capture start within
# 200 frames of the stimulus, and the ring of 2^14 frames does not wrap during the test.
ERROR_FRAME = 640
BURST_BYTES = 256
# Descriptor 1's LLR writes fail from byte 256 on, after its first burst.
LLR_GOOD_BYTES = 256


def error_windows(setup):
    """The memory's error windows, which the plusargs file must hold."""
    stride = toptest.slot_stride(setup)
    ring_low = toptest.RING_BASE + ERROR_FRAME * 32
    llr_low = toptest.LLR_BASE + stride + LLR_GOOD_BYTES
    return (f"+axi_mem_err_low={ring_low:010x} +axi_mem_err_high={ring_low + BURST_BYTES - 1:010x} "
            f"+axi_mem_err_resp=2 +axi_mem_wr_err_low={llr_low:010x} "
            f"+axi_mem_wr_err_high={toptest.LLR_BASE + 2 * stride - 1:010x} +axi_mem_wr_err_resp=2")


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed + 1100)
    mode = status_mode.test_mode()
    regs = toptest.load_regs()
    channel = toptest.standard_plants(mode, 1, rng, scale=0.005 + rng.uniform(-2e-4, 2e-4),
                                      snr_db=status_mode.SNR_DB, paths=status_mode.PATHS)[0]
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))
    if toptest.llr_bytes(mode) <= LLR_GOOD_BYTES:
        raise SystemExit(f"{toptest.llr_bytes(mode)} LLR bytes per packet reach no second burst")

    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, PACKETS, status_mode.LEAD_FB,
                GAP_FB, status_mode.TAIL_FB, status_mode.SNR_DB)
    setup = toptest.Setup(mode, [channel] * PACKETS)
    cfg = toptest.host_config(setup, regs, descriptors=0, capture=False)
    status_mode.descriptor_ring(cfg, setup, DESC_COUNT, PACKETS)
    cfg.save(out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, PACKETS))
    missing = set(error_windows(setup).split()) - set((HERE / "plusargs").read_text().split())
    if missing:
        raise SystemExit(f"plusargs lacks {' '.join(sorted(missing))}")


if __name__ == "__main__":
    main()
