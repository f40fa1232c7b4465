#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import benchtest  # noqa: E402
import mode as modes  # noqa: E402
import receiver  # noqa: E402
import toptest  # noqa: E402
from hostfile import ConfigFile  # noqa: E402

FIRST_LLR_GAIN = 13 / 256
SECOND_LLR_GAIN = 14 / 256
LEAD_FB = 400


def second_mode():
    """Same capture chain and resampler as the first mode, everything else changed."""
    mode = modes.Mode(fc_hz=60.5e3, cic_ratio=2, osr=2, n=512, lg=24, lpc=6, nblk=2, edge_nulls=32,
                      pilot_dp=2, omp_o=1, modulation="qpsk", pre_len=256, post_len=256, s_max=16)
    assert not mode.rule_violations()
    modes.build_tables(mode)
    mode.sweep_delay = receiver.sweep_delay(mode)
    return mode


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 500)
    first, second = toptest.e2e_mode(), second_mode()
    first.llr_gain, second.llr_gain = FIRST_LLR_GAIN, SECOND_LLR_GAIN
    second.tables["rs_proto"] = first.tables["rs_proto"]
    second.tables["fir"] = first.tables["fir"]
    plants = toptest.standard_plants(second, 1, rng, scale=0.004)
    setup = toptest.Setup(first, plants * 2, modes=[first, second])

    # The next mode goes in while packet 0 is open, so it stays pending until its end.
    change = benchtest.stream_frame(setup, LEAD_FB, first.pre_len + 64)
    extra = [("next_mode_from", 1), ("change_frame", change), ("settle", 1),
             ("final_config", "final.txt")]
    regs = benchtest.write(out, rng, setup, 2, lead_fb=LEAD_FB, extra=extra)
    toptest.mode_change_config(regs, second, bank=1 - toptest.HOST_BANK).save(
        out / "config_next.txt")

    # the second mode's reference lengths in the active set at the end
    final = ConfigFile(regs)
    lengths = regs.pack("RefLen", Pre=second.pre_len, Post=second.post_len)
    mask = regs.pack("RefLen", Pre=-1, Post=-1)
    final.expect(regs.offset("RefLen") + regs.params["EuActiveDelta"], lengths, mask)
    final.save(out / "final.txt")


if __name__ == "__main__":
    main()
