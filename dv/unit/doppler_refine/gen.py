import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import doppler_trials  # noqa: E402
import regmap  # noqa: E402

TRIALS = 4
RING_LOG2 = 14


def build(out, seed, trials=TRIALS, fc_hz=140e3, kind="multipath"):
    """One stream of trials with the model's estimates, plus the pass settings and prototype."""
    out = pathlib.Path(out)
    rng = np.random.default_rng(seed)
    mode = doppler_trials.make_mode(fc_hz)
    scales = doppler_trials.trial_list(trials, rng, repeats=max(trials // 10, 1))
    truth = doppler_trials.build_case(out, mode, kind, scales, seed)

    # The resampler prototype goes after the references, in the bank of rs_bank = 0.
    lines = (out / "tbl.txt").read_text().split("\n")[1:]
    lines = [line for line in lines if line]
    lines += [f"4 0 {index} {word}" for index, word in enumerate(regmap.proto_words(mode))]
    (out / "tbl.txt").write_text(f"{len(lines)}\n" + "\n".join(lines) + "\n")
    (out / "refine_cfg.txt").write_text(f"{doppler_trials.W_R} {RING_LOG2}\n")
    return mode, truth


if __name__ == "__main__":
    build(sys.argv[1], int(sys.argv[2]))
