#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import receiver  # noqa: E402
import refine  # noqa: E402
import setting  # noqa: E402
import topscene  # noqa: E402
from hostfile import ConfigFile  # noqa: E402


def main():
    out, seed = testscript.arguments()
    stream = topscene.draw_stream(seed, setting)
    mode, scale = stream.mode, stream.scale

    # span room of the planned layout, packet 0 below frame 0 and packet 1 above it
    starts = [refine.span_room(mode, receiver.corrected_time(
        mode, setting.planned_t_pre(mode, p, scale), scale)) for p in range(setting.PACKETS)]
    assert starts[0] < -setting.CLAIM_CLEARANCE, starts
    assert min(starts[1:]) > setting.CLAIM_CLEARANCE, starts
    skipped = sum(start < 0 for start in starts)

    extra = [("watch_job", 1), ("wait_cycles", setting.WAIT_CYCLES), ("final_config", "final.txt")]
    regs = topscene.write_stream(out, setting, mode, stream.channel, stream.seeds, setting.PACKETS,
                                 extra)

    # passes skipped over the whole stream, read once both jobs are done
    final = ConfigFile(regs)
    final.expect(regs.offset("RefineNoPeak"), skipped)
    final.save(out / "final.txt")
    print(f"W_r {mode.refine_win}, sweep_delay {mode.sweep_delay:.2f}, planned span room "
          f"{starts}, REFINE_NO_PEAK expected {skipped} at the end")


if __name__ == "__main__":
    main()
