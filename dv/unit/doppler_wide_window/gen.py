import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import mode as modes  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "doppler_common"))
import refine_case  # noqa: E402

RING_LOG2 = 14
SCALES = (0.0, -0.004, 0.004)
SNR_DB = 30.0

# Refinement window of each seed. At 280 and 300 lags both profiles hold wide plateaus of the
# block data beside the references, which the alignment floor must keep out of the scores.
WINDOWS = {1: 280, 2: 300, 3: 220}


def make_mode():
    """N 128 at OSR 4, one block and 128-sample hyperbolic references 8 samples from the block."""
    mode = modes.Mode(fc_hz=140e3, cic_ratio=24, osr=4, n=128, lg=32, lpc=8, nblk=1, pre_len=128,
                      post_len=128, gap=8, s_max=8, det_theta=0.25, det_hold=48, post_margin=16)
    modes.build_tables(mode)
    modes.use_hfm(mode)
    return mode


def build(out, seed):
    out = pathlib.Path(out)
    mode = make_mode()
    mode.refine_enable, mode.refine_win = True, WINDOWS[seed]
    assert not mode.rule_violations(), mode.rule_violations()

    refine_case.build_trials(out, mode, "one_path", refine_case.one_path_plant(SNR_DB), SCALES,
                             seed)
    refine_case.add_pass_tables(out, mode, mode.refine_win, RING_LOG2)
    return mode


if __name__ == "__main__":
    build(sys.argv[1], int(sys.argv[2]))
