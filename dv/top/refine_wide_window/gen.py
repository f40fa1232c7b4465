#!/usr/bin/env python3
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

import testscript  # noqa: E402
import numpy as np  # noqa: E402
import mode as modes  # noqa: E402
import plant  # noqa: E402
import scene  # noqa: E402
import toprefine  # noqa: E402
import toptest  # noqa: E402

# scale and W_r of each seed, every window above the 128-sample references
SETTING_OF_SEED = {1: (0.004, 300), 2: (0.0, 290), 3: (-0.004, 300)}
SNR_DB = 20.0
LEAD_FB = 480          # holds the W_r + rs_taps / 2 samples that the preamble span reads ahead
GAP_FB = 96
TAIL_FB = 600          # covers the postamble span and its claim end


def test_mode(refine_win):
    """N 128 at OSR 4 and R 2, one block, 128-sample hyperbolic references and the pass on."""
    mode = modes.Mode(fc_hz=60.5e3, cic_ratio=2, osr=4, n=128, lg=16, lpc=4, nblk=1, pilot_dp=2,
                      omp_o=2, modulation="qpsk", pre_len=128, post_len=128, refine_enable=True,
                      refine_win=refine_win)
    mode.s_max = min(32, mode.pilot_count // 4)
    modes.build_tables(mode)
    modes.use_hfm(mode)
    assert not mode.rule_violations(), mode.rule_violations()
    return mode


def setting_of(seed):
    return SETTING_OF_SEED.get(seed, SETTING_OF_SEED[1 + seed % len(SETTING_OF_SEED)])


def main():
    out, seed = testscript.arguments()
    rng = np.random.default_rng(seed + 2100)
    scale, refine_win = setting_of(seed)
    mode = test_mode(refine_win)
    path = plant.Path(delay=0.0, gain=np.exp(2j * np.pi * rng.uniform()), scale=scale,
                      fading_hz=0.0, fading_depth=0.0)
    channel = plant.Plant(paths=[path], snr_db=np.full(8, SNR_DB))
    tx_seed, plant_seed = (int(s) for s in rng.integers(1, 2 ** 31, 2))

    # The gain comes from the model with the pass off, whose coarse scale is within reach of
    # the plant at this SNR.
    coarse_mode = test_mode(refine_win)
    coarse_mode.refine_enable = False
    mode.llr_gain = toprefine.model_llr_gain(coarse_mode, [channel], seed, LEAD_FB, GAP_FB,
                                             TAIL_FB)
    scene.write(out / "scene.txt", tx_seed, plant_seed, channel, 1, LEAD_FB, GAP_FB, TAIL_FB,
                SNR_DB, extra=[("watch_job", 1)])
    (out / "gain.txt").write_text(f"{mode.llr_gain * 256:.0f}\n")
    setup = toptest.Setup(mode, [channel])
    toptest.host_config(setup, toptest.load_regs(), descriptors=1).save(out / "config.txt")
    (out / "dumps.txt").write_text(toptest.dump_list(setup, 1))
    print(f"scale {scale:+.4f}, W_r {refine_win}, L_nom {mode.l_nom}, "
          f"sweep_delay {mode.sweep_delay:.2f}, LLR gain {mode.llr_gain * 256:.0f}/256")


if __name__ == "__main__":
    main()
