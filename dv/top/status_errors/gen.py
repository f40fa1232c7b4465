#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import scene  # noqa: E402
import status_mode  # noqa: E402
import toptest  # noqa: E402

PACKETS = 4
DESC_COUNT = 8
GAP_FB = 500
WATCHDOG_CYCLES = 10_000
# Commits are played this many fb samples after a packet's end, well inside the gap and after
# the postamble has closed the packet.
COMMIT_AFTER_FB = 250


def watchdog_events(regs, frame, cycles):
    """Shadow JOB_WATCHDOG and COMMIT at one frame, then COMMIT_STATUS for the log."""
    return [("event", f"{frame} write {regs.offset('JobWatchdog'):x} "
                      f"{regs.pack('JobWatchdog', Cycles=cycles):x}"),
            ("event", f"{frame} write {regs.offset('Commit'):x} {regs.pack('Commit', Go=1):x}"),
            ("event", f"{frame} read {regs.offset('CommitStatus'):x}")]


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed + 700)
    mode = status_mode.test_mode()
    regs = toptest.load_regs()
    channel = toptest.standard_plants(mode, 1, rng, scale=0.005 + rng.uniform(-2e-4, 2e-4),
                                      snr_db=status_mode.SNR_DB, paths=status_mode.PATHS)[0]
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))

    # packet 2 runs with the watchdog, packet 3 without it again
    gaps = [GAP_FB] * PACKETS
    frames = status_mode.frames_per_fb(mode)
    events = []
    for packet, cycles in ((1, WATCHDOG_CYCLES), (2, 0)):
        end = status_mode.packet_start(mode, packet, gaps) + mode.packet_fb
        events += watchdog_events(regs, (end + COMMIT_AFTER_FB) * frames, cycles)
    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, PACKETS, status_mode.LEAD_FB,
                GAP_FB, status_mode.TAIL_FB, status_mode.SNR_DB, events)

    setup = toptest.Setup(mode, [channel] * PACKETS)
    cfg = toptest.host_config(setup, regs, descriptors=0, capture=False)
    status_mode.descriptor_ring(cfg, setup, DESC_COUNT, PACKETS)
    cfg.save(out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, PACKETS))


if __name__ == "__main__":
    main()
