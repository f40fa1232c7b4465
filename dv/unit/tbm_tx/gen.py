#!/usr/bin/env python3
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import mode as modes  # noqa: E402
import toptest  # noqa: E402
from hostfile import ConfigFile  # noqa: E402
from regmap import (TABLE_MAP, TABLE_POSTAMBLE, TABLE_PREAMBLE,  # noqa: E402
                    RegisterMap, map_words, mode_registers, reference_words)

BANK = 1


def test_modes():
    """One mode per modulation, ZP and CP, both OSR values and three CIC ratios."""
    qpsk = toptest.e2e_mode()
    bpsk = modes.Mode(fc_hz=40e3, cic_ratio=1, osr=4, n=128, lg=16, lpc=4, cp_mode=True, nblk=2,
                      pilot_dp=2, modulation="bpsk", pre_len=96, post_len=64)
    qam16 = modes.Mode(fc_hz=30e3, cic_ratio=3, osr=2, n=512, lg=48, lpc=8, nblk=2, pilot_dp=4,
                       modulation="16qam", pre_len=256, post_len=256, inband_null_every=5)
    qam64 = modes.Mode(fc_hz=70e3, cic_ratio=1, osr=4, n=256, lg=32, lpc=8, cp_mode=True, nblk=2,
                       pilot_dp=2, pilot_wrap=False, modulation="64qam", pre_len=128, post_len=192)
    for mode in (bpsk, qam16, qam64):
        modes.build_tables(mode)
    return [qpsk, bpsk, qam16, qam64]


def main():
    out = Path(sys.argv[1])
    regs = RegisterMap()
    params = []
    for index, mode in enumerate(test_modes()):
        cfg = ConfigFile(regs)
        cfg.table(TABLE_PREAMBLE, BANK, reference_words(mode.tables["pre"]))
        cfg.table(TABLE_POSTAMBLE, BANK, reference_words(mode.tables["post"]))
        cfg.table(TABLE_MAP, BANK, map_words(mode.tables["map"], mode.pilot_bins(),
                                             mode.pilot_symbols()))
        for offset, value in mode_registers(regs, mode, toptest.RING_BASE, bank=BANK,
                                            chain_bank=BANK):
            cfg.write(offset, value)
        cfg.save(out / f"config_{index}.txt")
        params.append(toptest.mode_params(mode))
    (out / "modes.json").write_text(json.dumps(params, indent=1))
    (out / "mode_count.txt").write_text(f"{len(params)}\n")


if __name__ == "__main__":
    main()
