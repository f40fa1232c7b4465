#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import setting  # noqa: E402
import topscene  # noqa: E402
import toptest  # noqa: E402


def main():
    out, seed = testscript.arguments()
    stream = topscene.draw_stream(seed, setting)
    mode, scale = stream.mode, stream.scale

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
    topscene.write_stream(out, setting, mode, stream.channel, stream.seeds, setting.PACKETS, events,
                          descriptors=0)
    print(f"claim near [{start}, {end}), writer at the claim near frame {wrap}, "
          f"ring read at {early} and {late}, descriptor posted at {late}")


if __name__ == "__main__":
    main()
