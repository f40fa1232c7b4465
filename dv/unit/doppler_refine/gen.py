import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import doppler_trials  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "doppler_common"))
import refine_case  # noqa: E402

TRIALS = 4
RING_LOG2 = 14


def build(out, seed, trials=TRIALS, fc_hz=140e3, kind="multipath"):
    """One stream of trials with the model's estimates, plus the pass settings and prototype."""
    out = pathlib.Path(out)
    rng = np.random.default_rng(seed)
    mode = doppler_trials.make_mode(fc_hz)
    scales = doppler_trials.trial_list(trials, rng, repeats=max(trials // 10, 1))
    truth = doppler_trials.build_case(out, mode, kind, scales, seed)

    refine_case.add_pass_tables(out, mode, doppler_trials.W_R, RING_LOG2)
    return mode, truth


if __name__ == "__main__":
    build(sys.argv[1], int(sys.argv[2]))
