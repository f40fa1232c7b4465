#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import mode as modes                                          # noqa: E402
import receiver                                               # noqa: E402
from hostfile import ConfigFile                               # noqa: E402
from regmap import (COMMIT_APPLIED, TABLE_MAP, RegisterMap,   # noqa: E402
                    map_words, mode_registers)

RING_BASE = 0x0100_0000


def main():
    out = testscript.folder()
    regs = RegisterMap()
    cfg = ConfigFile(regs)
    p = regs.params

    # identity
    cfg.expect(regs.offset("Id"), regs.reset_values["ID"])
    cfg.expect(regs.offset("Version"), regs.reset_values["VERSION"])

    # one legal mode, applied at once because the detector is off
    mode = modes.build_tables(modes.Mode())
    mode.sweep_delay = receiver.sweep_delay(mode)
    legal = mode_registers(regs, mode, RING_BASE)
    for offset, value in legal:
        cfg.write(offset, value)
    cfg.commit(COMMIT_APPLIED)
    delta = p["EuActiveDelta"]
    for offset, value in legal:
        cfg.expect(offset + delta, value)

    # the active map bank refuses writes, the other bank takes them
    words = map_words(mode.tables["map"], mode.pilot_bins(), mode.pilot_symbols())
    cfg.table(TABLE_MAP, 0, words[:2], refused=True)
    cfg.table(TABLE_MAP, 1, words[:2])

    # one broken rule at a time, then the legal value back
    def refuse(reg, rule, **fields):
        offset = regs.offset(reg)
        original = dict(legal)[offset]
        value = original
        for name, field_value in fields.items():
            lsb, width = regs.field(reg, name)
            value = (value & ~(((1 << width) - 1) << lsb)) | ((field_value & ((1 << width) - 1)) << lsb)
        cfg.write(offset, value)
        cfg.refused(rule)
        cfg.write(offset, original)

    refuse("Cic", "decimation", Ratio=0)
    refuse("Cic", "decimation", Ratio=65)
    refuse("BlockFmt", "osr", OsrLog2=3)
    refuse("NcoWord", "carrier", Word=int(160e3 / modes.FS_HZ * 2 ** 32))
    refuse("BlockFmt", "subcarriers", NLog2=14)
    refuse("Guard", "guard", Lpc=mode.lg)
    refuse("PilotCount", "pilots", Count=4096)
    # the comb must stay within signed subcarriers -N/2 to N/2 - 1
    span = (mode.pilot_count - 1) * mode.pilot_dp
    refuse("Pilot", "pilots", K0=mode.n - mode.pilot_dp)
    refuse("Pilot", "pilots", K0=mode.n // 2 - span)
    refuse("Pilot", "pilots", K0=-(mode.n // 2) - 1)
    refuse("Omp", "sparsity", SMax=mode.pilot_count // 4 + 1)
    refuse("Omp", "sparsity", SMax=0)
    refuse("Omp", "dictionary", OLog2=2)
    refuse("RefLen", "reference", Pre=63)
    refuse("RefLen", "reference", Post=4097)
    refuse("RingSize", "ring", Log2=6)
    refuse("CfoCtrl", "cfo_grid", Count=33)
    refuse("CfoGrid", "cfo_grid", Step=129)
    refuse("CfoCtrl", "cfo_grid", Refine=13)
    refuse("Resampler", "resampler", Taps=0)
    refuse("Resampler", "resampler", Taps=65)
    refuse("DetTheta", "detector", Theta=0)
    refuse("DetCtrl", "detector", Mask=0)
    refuse("Nblk", "packet", Count=0)
    refuse("LNom", "packet", Length=mode.d0 + mode.nblk * mode.block_fb - 1)
    refuse("Pilot", "pilots", DpLog2=0)

    # both ends of the signed comb at the band edge are legal
    for k0 in (mode.n // 2 - 1 - span, -(mode.n // 2)):
        cfg.write_reg("Pilot", K0=k0, DpLog2=mode.pilot_dp.bit_length() - 1)
        cfg.commit(COMMIT_APPLIED)
        cfg.expect(regs.offset("Pilot") + delta, regs.pack("Pilot", K0=k0, DpLog2=mode.pilot_dp.bit_length() - 1))
    cfg.write(regs.offset("Pilot"), dict(legal)[regs.offset("Pilot")])
    cfg.commit(COMMIT_APPLIED)

    # guard at the dictionary limit Lg < N / Dp, with the packet stretched to hold it
    limit = mode.n // mode.pilot_dp
    refuse("Guard", "dictionary", Lg=limit)
    longest = mode.d0 + mode.nblk * mode.osr * (mode.n + limit - 1) + mode.gap
    cfg.write_reg("LNom", Length=longest)
    cfg.write_reg("Guard", Lg=limit - 1, Lpc=mode.lpc)
    cfg.commit(COMMIT_APPLIED)
    cfg.expect(regs.offset("Guard") + delta, regs.pack("Guard", Lg=limit - 1, Lpc=mode.lpc))
    for reg in ("LNom", "Guard"):
        cfg.write(regs.offset(reg), dict(legal)[regs.offset(reg)])
    cfg.commit(COMMIT_APPLIED)

    # nothing refused reached the active set
    for offset, value in legal:
        cfg.expect(offset + delta, value)
    cfg.save(out / "config.txt")


if __name__ == "__main__":
    main()
