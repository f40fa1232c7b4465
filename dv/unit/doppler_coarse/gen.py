import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import doppler_trials  # noqa: E402

TRIALS = 12

seed = int(sys.argv[2])
rng = np.random.default_rng(seed)
mode = doppler_trials.make_mode(140e3)
scales = doppler_trials.trial_list(TRIALS, rng)
doppler_trials.build_case(sys.argv[1], mode, "multipath", scales, seed)
