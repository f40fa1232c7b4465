#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import benchtest  # noqa: E402
import setting  # noqa: E402
import topscene  # noqa: E402


def main():
    out, seed = testscript.arguments()
    stream = topscene.draw_stream(seed, setting, scale=0.005)
    topscene.write_stream(out, setting, stream.mode, stream.channel, stream.seeds, setting.PACKETS)
    benchtest.print_paths(stream.channel)


if __name__ == "__main__":
    main()
