import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
import doppler_trials  # noqa: E402
import refine  # noqa: E402

sys.path.insert(0, str(HERE.parent / "doppler_common"))
from refine_case import model_outcome, read_case  # noqa: E402

import gen  # noqa: E402

TARGET = doppler_trials.TARGET

# The design and the model refine from coarse times that differ by a few hundredths of a sample,
# and each end is rounded to 1/256 sample, so their intervals are held to 0.014 sample as in the
# doppler_refine harness.
MODEL_SAMPLES = 0.014
COARSE_BOUND = 1e-4        # coarse estimate against the plant, one path at high SNR
START_REACH = 100          # coarse preamble time against the packet start, samples


def main(out):
    out = pathlib.Path(out)
    truth, window, bb, jobs, completions = read_case(out)
    mode = gen.make_mode()
    bound = refine.interval_bound(mode)
    failures = []
    print(f"W_r {window}, interval bound {bound} lags, L_nom {mode.l_nom}")
    if not len(jobs) == len(completions) == len(truth):
        failures.append(f"{len(jobs)} passes and {len(completions)} completions for "
                        f"{len(truth)} trials")
    for entry, job, done in zip(truth, jobs, completions):
        name = f"trial {entry['trial']} (a {entry['scale']:+.3f})"
        if abs(job["coarse_t_pre"] - entry["start"]) > START_REACH or "scale" not in job:
            failures.append(f"{name}: no pass near the packet start")
            continue
        coarse = job["coarse_scale"]

        # The sequencer keeps the coarse values on RefineNoPeak and on a ratio outside 1/2 to 2.
        ratio = (job["rsp_t_post"] - job["rsp_t_pre"]) / mode.l_nom
        kept = job["status"] != 0 or not 0.5 <= ratio < 2
        outcome, model_scale, why = model_outcome(mode, bb, job, window)
        print(f"{name}: pass status {job['status']}, coarse {coarse - entry['scale']:+.2e} "
              f"and job {job['scale'] - entry['scale']:+.2e} from the plant, model "
              f"{outcome} ({why})")

        if abs(coarse - entry["scale"]) > COARSE_BOUND:
            failures.append(f"{name}: coarse scale {coarse - entry['scale']:+.2e} from the plant")
        if outcome == "kept":
            if not kept:
                failures.append(f"{name}: design refined to {job['scale']:+.6f}, the model keeps "
                                f"the coarse {coarse:+.6f}")
            elif (job["scale"], job["t_pre"], job["t_post"]) != \
                    (coarse, job["coarse_t_pre"], job["coarse_t_post"]):
                failures.append(f"{name}: coarse record not kept")
        else:
            limit = bound * (1 + coarse) / mode.l_nom
            if kept:
                failures.append(f"{name}: design kept the coarse values, the model refines")
            elif abs(job["scale"] - coarse) > limit:
                failures.append(f"{name}: refined scale {job['scale'] - coarse:+.2e} from the "
                                f"coarse, more than {limit:.2e}")
            elif abs(job["scale"] - model_scale) * mode.l_nom > MODEL_SAMPLES:
                failures.append(f"{name}: refined scale {job['scale'] - model_scale:+.2e} from "
                                "the model's")
            elif abs(job["scale"] - entry["scale"]) > TARGET:
                failures.append(f"{name}: refined scale {job['scale'] - entry['scale']:+.2e} "
                                "from the plant")
        if done["status"] != 0 or (done["scale"], done["t_pre"]) != (job["scale"], job["t_pre"]):
            failures.append(f"{name}: completion lacks the job's record")

    for failure in failures:
        print("FAIL:", failure)
    print("CHECK PASSED" if not failures else "CHECK FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
