import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import doppler_trials  # noqa: E402
import refine  # noqa: E402

TARGET = doppler_trials.TARGET

# The design and the model refine from coarse times that differ by up to about 0.03 sample, and
# each end of the pass is quantized to 1/256 sample, so the two refined scales are held to 4e-6
# (0.014 sample over L_nom) rather than to the last bit.
MODEL_BOUND = 4e-6

# The refined preamble time of the model lies within 0.46 sample of the arrival of the path it
# takes at 140 kHz. With two equal paths that may be the later one.
START_BOUND = 1.0

# A slip in the residual sweep correction moves t_pre by sweep_delay (a' - a), 0.23 sample for
# 1e-5 at 140 kHz, so t_pre and rs_start are held to 0.1 sample of the model's.
TIME_BOUND = 0.1


def read_passes(path):
    """Groups refine.txt into one record per job: request, answer and first block."""
    jobs = []
    for line in pathlib.Path(path).read_text().splitlines():
        kind, *fields = line.split()
        if kind == "req":
            jobs.append({"tag": int(fields[0]), "coarse_t_pre": int(fields[1], 16) / 256,
                         "coarse_t_post": int(fields[2], 16) / 256,
                         "coarse_scale": int(fields[3], 16) / 2 ** 32 - 1})
        elif kind == "rsp" and jobs:
            jobs[-1].update(status=int(fields[0]), rsp_t_pre=int(fields[1], 16) / 256,
                            rsp_t_post=int(fields[2], 16) / 256, cycles=int(fields[3]))
        elif kind == "blk" and jobs:
            jobs[-1].update(t_pre=int(fields[1], 16) / 256, t_post=int(fields[2], 16) / 256,
                            scale=int(fields[3], 16) / 2 ** 32 - 1,
                            rs_start=int(fields[4], 16) / 2 ** 32)
    return jobs


def stage_estimate(mode, bb, job):
    """Model refinement from the design's own coarse record, printed for diagnosis only."""
    found = refine.refine_job(mode, bb, job["coarse_t_pre"], job["coarse_t_post"],
                              job["coarse_scale"], doppler_trials.W_R)
    return found.scale


def score(out):
    """Rows of the refined trials, the failures and the printed table of one simulation."""
    out = pathlib.Path(out)
    truth = json.loads((out / "truth.json").read_text())
    jobs = read_passes(out / "refine.txt")
    completions = doppler_trials.read_results(out / "results.txt")
    mode = doppler_trials.make_mode(truth[0]["fc_hz"])
    re, im = doppler_trials.read_frames(out / "frames.hex")
    bb = re + 1j * im
    failures = []
    lines = [f"{'trial':>5} {'scale':>10} {'coarse':>9} {'refined':>9} {'model':>9} "
             f"{'rtl-model':>9} {'stage':>9} {'t_pre':>7} {'cycles':>8}"]
    rows = []
    for entry in truth:
        near = [j for j in jobs if abs(j["coarse_t_pre"] - entry["start"]) < 1500]
        if len(near) != 1 or "scale" not in near[0]:
            failures.append(f"trial {entry['trial']}: {len(near)} refined jobs")
            continue
        job = near[0]
        error = job["scale"] - entry["scale"]
        versus_model = job["scale"] - entry["refined_scale"]
        stage = job["scale"] - stage_estimate(mode, bb, job)
        arrivals = [entry["start"] + path[0] * 1e-3 * mode.fb for path in entry["paths"]]
        start_error = min((job["t_pre"] - t for t in arrivals), key=abs)
        offset = entry["start"] - doppler_trials.LEAD_FB
        model_t_pre = entry["refined_t_pre"] + offset
        lead = mode.d0 - mode.osr * mode.lpc
        model_rs_start = model_t_pre + lead * (1 + entry["refined_scale"])
        rows.append({"trial": entry["trial"], "scale": entry["scale"], "error": error,
                     "model_error": entry["refined_scale"] - entry["scale"],
                     "versus_model": versus_model, "stage": stage, "cycles": job["cycles"],
                     "start_error": start_error, "t_pre_diff": job["t_pre"] - model_t_pre,
                     "rs_start_diff": job["rs_start"] - model_rs_start})
        lines.append(f"{entry['trial']:>5} {entry['scale']:>+10.6f} "
              f"{job['coarse_scale'] - entry['scale']:>+9.1e} {error:>+9.1e} "
              f"{entry['refined_scale'] - entry['scale']:>+9.1e} {versus_model:>+9.1e} "
              f"{stage:>+9.1e} {start_error:>+7.3f} {job['cycles']:>8}")

        if job["status"] != 0:
            failures.append(f"trial {entry['trial']}: pass status {job['status']}")
        if not abs(error) <= TARGET:
            failures.append(f"trial {entry['trial']}: refined scale off the plant by {error:+.2e}")
        if not abs(versus_model) <= MODEL_BOUND:
            failures.append(f"trial {entry['trial']}: refined scale off the model's by "
                            f"{versus_model:+.2e}")
        if not abs(start_error) <= START_BOUND:
            failures.append(f"trial {entry['trial']}: refined t_pre {start_error:+.3f} sample "
                            "from the nearest path")
        for name, seen, expected in (("t_pre", job["t_pre"], model_t_pre),
                                     ("rs_start", job["rs_start"], model_rs_start)):
            if not abs(seen - expected) <= TIME_BOUND:
                failures.append(f"trial {entry['trial']}: {name} {seen:.3f}, model {expected:.3f}")
        done = [c for c in completions if abs(c["t_pre"] - entry["start"]) < 1500]
        if len(done) != 1 or done[0]["status"] != 0 or done[0]["scale"] != job["scale"]:
            failures.append(f"trial {entry['trial']}: completion lacks the refined record")

    return rows, failures, lines


def main(out):
    rows, failures, lines = score(out)
    print("\n".join(lines))
    if rows:
        errors = [row["error"] for row in rows]
        print(f"within {TARGET:.0e}: design {doppler_trials.fraction_within(errors):.3f}, model "
              f"{doppler_trials.fraction_within([r['model_error'] for r in rows]):.3f} "
              f"over {len(rows)} trials, largest design-model difference "
              f"{max(abs(r['versus_model']) for r in rows):.1e}, pass "
              f"{min(r['cycles'] for r in rows)} to {max(r['cycles'] for r in rows)} cycles")
    (pathlib.Path(out) / "refined.json").write_text(json.dumps(rows, indent=1))
    for failure in failures:
        print("FAIL:", failure)
    print("CHECK PASSED" if not failures else "CHECK FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
