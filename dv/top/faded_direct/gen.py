#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import setting  # noqa: E402
import topscene  # noqa: E402


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed)
    mode = setting.test_mode()
    channel = setting.channel(mode, rng)
    seeds = topscene.stream_seeds(rng)
    start, stop = setting.fade(mode, channel.paths[0].scale)
    extra = [("ramp", f"0 {start:.9e} {stop:.9e} 1.0 0.0"), ("wait_cycles", setting.WAIT_CYCLES)]
    topscene.write_stream(out, setting, mode, channel, seeds, 1, extra)
    print(f"L_nom {mode.l_nom}, W_r {mode.refine_win}, sweep_delay {mode.sweep_delay:.1f}, "
          f"direct path fades from {start * 1e3:.3f} to {stop * 1e3:.3f} ms")


if __name__ == "__main__":
    main()
