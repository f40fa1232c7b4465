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

PACKETS = 1
DESC_COUNT = 4
GAP_FB = 300
EVENT_SPACING = 64     # ADC frames, several thousand cycles against a fetch of under a hundred
IRQ_DESC_ERROR = 7
STATUS_DESC_ERROR = 3

# HOST STEPS
# Every step is played before the packet starts. A read names the bit it expects, and the bench
# clears every pending cause after each step, which is the W1C that the second read of a pair
# looks behind. The window on descriptor 0 stays in place for the first DESC_CLEAR, so the
# refetch fails a second time, and is lifted before the second.
STEPS = (
    ("read", "IrqStatus", IRQ_DESC_ERROR, 1, "first failed fetch"),
    ("read", "IrqStatus", IRQ_DESC_ERROR, 0, "W1C with the error held"),
    ("clear", None, None, None, "DESC_CLEAR, window still in place"),
    ("read", "IrqStatus", IRQ_DESC_ERROR, 1, "second failed fetch"),
    ("read", "IrqStatus", IRQ_DESC_ERROR, 0, "W1C with the error held again"),
    ("mend", None, None, None, "window lifted"),
    ("clear", None, None, None, "DESC_CLEAR, good fetch"),
    ("read", "Status", STATUS_DESC_ERROR, 0, "after the good fetch"),
    ("read", "IrqStatus", IRQ_DESC_ERROR, 0, "after the good fetch"),
)


def error_window():
    """The memory's window on descriptor 0, which the plusargs file must hold."""
    return (f"+axi_mem_rd_err_low={toptest.DESC_BASE:010x} "
            f"+axi_mem_rd_err_high={toptest.DESC_BASE + 127:010x} +axi_mem_rd_err_resp=2")


def host_events(regs):
    clear = regs.pack("Ctrl", CaptureEn=1, DetEn=1, DescClear=1)
    events = []
    for number, (kind, register, _, _, _) in enumerate(STEPS, start=1):
        frame = number * EVENT_SPACING
        if kind == "read":
            events.append(("event", f"{frame} read {regs.offset(register):x}"))
        elif kind == "clear":
            events.append(("event", f"{frame} write {regs.offset('Ctrl'):x} {clear:x}"))
        else:
            events.append(("event", f"{frame} reads_ok {toptest.DESC_BASE:x}"))
    return events


def main():
    out, seed = Path(sys.argv[1]), int(sys.argv[2])
    rng = np.random.default_rng(seed + 1700)
    mode = status_mode.test_mode()
    regs = toptest.load_regs()
    channel = toptest.standard_plants(mode, 1, rng, scale=0.005 + rng.uniform(-2e-4, 2e-4),
                                      snr_db=status_mode.SNR_DB, paths=status_mode.PATHS)[0]
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))
    lead_fb = (len(STEPS) + 2) * EVENT_SPACING // status_mode.frames_per_fb(mode)
    if lead_fb < status_mode.LEAD_FB:
        lead_fb = status_mode.LEAD_FB
    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, PACKETS, lead_fb, GAP_FB,
                status_mode.TAIL_FB, status_mode.SNR_DB, host_events(regs))

    # IrqDescError is left out of IRQ_ENABLE, so that the bench serves it only between steps.
    setup = toptest.Setup(mode, [channel] * PACKETS)
    cfg = toptest.host_config(setup, regs, descriptors=0, capture=False)
    cfg.write(regs.offset("IrqEnable"), ((1 << 11) - 1) & ~(1 << IRQ_DESC_ERROR))
    status_mode.descriptor_ring(cfg, setup, DESC_COUNT, PACKETS)
    cfg.save(out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, PACKETS))
    missing = set(error_window().split()) - set((HERE / "plusargs").read_text().split())
    if missing:
        raise SystemExit(f"plusargs lacks {' '.join(sorted(missing))}")


if __name__ == "__main__":
    main()
