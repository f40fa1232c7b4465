import importlib.util
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
import doppler_trials  # noqa: E402

# Every seed runs one carrier, odd seeds 140 kHz and even seeds 10 kHz.
CARRIERS = (140e3, 10e3)
SCALES = (-0.01, 0.0, 0.01)
TRIALS_PER_SCALE = 1


def harness(name):
    """A script of the doppler_refine bench, loaded under its own name because this folder has
    files of the same names."""
    path = HERE.parent / "doppler_refine" / f"{name}.py"
    spec = importlib.util.spec_from_file_location(f"doppler_refine_{name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def carrier(seed):
    return CARRIERS[(seed - 1) % len(CARRIERS)]


def build(out, seed):
    """The doppler_refine stream at the scales of the test plan. Its generator draws a scale list
    of its own, so the draw is replaced by the fixed list for the duration of the call."""
    rng = np.random.default_rng(seed)
    scales = [float(s) for s in rng.permutation(np.repeat(SCALES, TRIALS_PER_SCALE))]
    refine_gen = harness("gen")
    drawn = doppler_trials.trial_list
    doppler_trials.trial_list = lambda count, generator, repeats=1: list(scales)
    try:
        refine_gen.build(out, seed, trials=len(scales), fc_hz=carrier(seed), kind="multipath")
    finally:
        doppler_trials.trial_list = drawn
    print(f"fc {carrier(seed) / 1e3:.0f} kHz, scales " + " ".join(f"{s:+.2%}" for s in scales))


if __name__ == "__main__":
    build(sys.argv[1], int(sys.argv[2]))
