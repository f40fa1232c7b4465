import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
import refine  # noqa: E402

sys.path.insert(0, str(HERE.parent / "doppler_common"))
from refine_case import model_outcome, read_case  # noqa: E402

import gen  # noqa: E402

# The design and the model refine from coarse times that differ by a few hundredths of a sample,
# and each end is rounded to 1/256 sample, so their intervals are held to 0.014 sample as in the
# doppler_refine harness.
MODEL_SAMPLES = 0.014
PLANT_BOUND = 2e-4         # refined or coarse scale against the plant
START_REACH = 100          # coarse preamble time against the packet start, samples


def main(out):
    out = pathlib.Path(out)
    truth, window, bb, jobs, completions = read_case(out)
    mode = gen.make_mode()
    bound = refine.interval_bound(mode)
    failures = []
    print(f"W_r {window}, interval bound {bound} lags, L_nom {mode.l_nom}")
    if not len(jobs) == len(completions) == len(truth):
        failures.append(("stream", f"{len(jobs)} passes and {len(completions)} completions "
                                   f"for {len(truth)} trials"))
    for entry, job, done in zip(truth, jobs, completions):
        name = f"trial {entry['trial']} (a {entry['scale']:+.3f})"
        key = f"trial{entry['trial']}"
        if abs(job["coarse_t_pre"] - entry["start"]) > START_REACH or "scale" not in job:
            failures.append((f"{key}.pass", f"{name}: no pass near the packet start"))
            continue
        coarse = job["coarse_scale"]

        # The sequencer keeps the coarse values on RefineNoPeak and on a ratio outside 1/2 to 2.
        ratio = (job["rsp_t_post"] - job["rsp_t_pre"]) / mode.l_nom
        kept = job["status"] != 0 or not 0.5 <= ratio < 2
        outcome, model_scale, why = model_outcome(mode, bb, job, window)
        _, unfloored, unfloored_why = model_outcome(mode, bb, job, window, floor=0.0)
        print(f"{name}: pass status {job['status']}, coarse {coarse - entry['scale']:+.2e} "
              f"and job {job['scale'] - entry['scale']:+.2e} from the plant, model "
              f"{outcome} ({why}), model without the floor {unfloored - entry['scale']:+.2e} "
              f"({unfloored_why})")

        if abs(coarse - entry["scale"]) > PLANT_BOUND:
            failures.append((f"{key}.coarse", f"{name}: coarse scale "
                             f"{coarse - entry['scale']:+.2e} from the plant"))
        if outcome == "kept":
            if not kept:
                failures.append((f"{key}.outcome", f"{name}: design refined to "
                                 f"{job['scale']:+.6f}, the model keeps the coarse {coarse:+.6f}"))
            elif (job["scale"], job["t_pre"], job["t_post"]) != \
                    (coarse, job["coarse_t_pre"], job["coarse_t_post"]):
                failures.append((f"{key}.record", f"{name}: coarse record not kept"))
        elif kept:
            failures.append((f"{key}.outcome",
                             f"{name}: design kept the coarse values, the model refines"))
        elif abs(job["scale"] - model_scale) * mode.l_nom > MODEL_SAMPLES:
            failures.append((f"{key}.model", f"{name}: refined scale {job['scale']:+.6f} is "
                             f"{job['scale'] - model_scale:+.2e} from the model's"))

        # whatever the model says, a refined scale must stay near the plant
        if not kept and abs(job["scale"] - entry["scale"]) > PLANT_BOUND:
            failures.append((f"{key}.plant", f"{name}: refined scale {job['scale']:+.6f} is "
                             f"{job['scale'] - entry['scale']:+.2e} from the plant"))
        if done["status"] != 0 or (done["scale"], done["t_pre"]) != (job["scale"], job["t_pre"]):
            failures.append((f"{key}.completion", f"{name}: completion lacks the job's record"))

    for check, text in failures:
        print(f"CHECK FAIL {check}: {text}")
    print(f"CHECK END {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
