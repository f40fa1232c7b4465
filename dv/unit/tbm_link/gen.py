#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import toptest  # noqa: E402
from hostfile import ConfigFile  # noqa: E402
from regmap import (TABLE_MAP, TABLE_POSTAMBLE, TABLE_PREAMBLE,  # noqa: E402
                    RegisterMap, map_words, mode_registers, reference_words)


def main():
    out = Path(sys.argv[1])
    regs = RegisterMap()
    mode = toptest.e2e_mode()
    cfg = ConfigFile(regs)
    cfg.table(TABLE_PREAMBLE, toptest.HOST_BANK, reference_words(mode.tables["pre"]))
    cfg.table(TABLE_POSTAMBLE, toptest.HOST_BANK, reference_words(mode.tables["post"]))
    cfg.table(TABLE_MAP, toptest.HOST_BANK, map_words(mode.tables["map"], mode.pilot_bins(),
                                                      mode.pilot_symbols()))
    for offset, value in mode_registers(regs, mode, toptest.RING_BASE, bank=toptest.HOST_BANK,
                                        chain_bank=toptest.HOST_BANK):
        cfg.write(offset, value)
    cfg.save(out / "config.txt")


if __name__ == "__main__":
    main()
