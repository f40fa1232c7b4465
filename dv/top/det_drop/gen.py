#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE.parent / "status_errors"))

import scene  # noqa: E402
import setting  # noqa: E402
import status_mode  # noqa: E402
import toptest  # noqa: E402

# fb samples kept clear around a reference for the path spread and the correlation's width
CLEARANCE = 60


def check_layout(mode):
    """Packet 1 starts after packet 0's block inside its window, packet 2 after packet 1's block
    inside packet 1's window while packet 0 is still open, and packet 2's postamble falls after
    packet 1's window, so no postamble closes packets 0 or 1."""
    second = setting.SECOND_AFTER
    third = second + setting.THIRD_AFTER
    block_end = mode.d0 + mode.nblk * mode.block_fb
    first_window = setting.windows(mode, 0)
    second_window = setting.windows(mode, second)
    rules = [
        (first_window[0] <= second, "packet 1 before packet 0's window"),
        (second >= block_end + CLEARANCE, "packet 1 on packet 0's block"),
        (third >= second + block_end + CLEARANCE, "packet 2 on packet 1's block"),
        (third >= second_window[0], "packet 2 before packet 1's window"),
        (third + mode.det_hold + CLEARANCE <= first_window[1], "packet 2 after packet 0 closes"),
        (third + mode.l_nom >= second_window[1] + CLEARANCE, "packet 2's postamble in a window"),
    ]
    for held, text in rules:
        if not held:
            raise SystemExit(f"layout: {text}, L_nom {mode.l_nom}")


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed + 1300)
    mode = setting.test_mode()
    check_layout(mode)
    regs = toptest.load_regs()
    channel = toptest.standard_plants(mode, 1, rng, scale=setting.SCALE + rng.uniform(-2e-4, 2e-4),
                                      snr_db=setting.SNR_DB, paths=setting.PATHS)[0]
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))

    # A negative gap starts the next packet inside the slot of the one before.
    extra = [("missing_post", 0), ("missing_post", 1), ("jobs", setting.JOBS), ("settle", 1),
             ("gap_after", f"0 {setting.SECOND_AFTER - mode.packet_fb}"),
             ("gap_after", f"1 {setting.THIRD_AFTER - mode.packet_fb}")]
    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, setting.PACKETS, setting.LEAD_FB,
                setting.GAP_FB, setting.TAIL_FB, setting.SNR_DB, extra)
    setup = toptest.Setup(mode, [channel] * setting.PACKETS)
    cfg = toptest.host_config(setup, regs, descriptors=0, capture=False)
    status_mode.descriptor_ring(cfg, setup, setting.DESC_COUNT, setting.POSTED)
    cfg.save(out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, setting.POSTED))
    print(f"L_nom {mode.l_nom}, window {setting.windows(mode, 0)}, packets 1 and 2 at "
          f"{setting.SECOND_AFTER} and {setting.SECOND_AFTER + setting.THIRD_AFTER}")


if __name__ == "__main__":
    main()
