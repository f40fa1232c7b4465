#!/usr/bin/env python3
import os

for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import argparse
import concurrent.futures
import json
import shutil
import subprocess
import sys
import time
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv" / "model"))
import check  # noqa: E402
import doppler_trials  # noqa: E402
import gen  # noqa: E402

POINTS = {
    "fc140k": (140e3, "multipath"),
    "fc10k": (10e3, "multipath"),
    "fc140k_two_path": (140e3, "two_path"),
}


# BUILD
def build_simulator(build):
    obj = build / "obj"
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
           "-Wno-style", "--x-initial", "unique", "--x-assign", "unique", "-CFLAGS", "-O1",
           "--build-jobs", "1", "--top-module", "tb", "-Mdir", str(obj), "-o", "Vtb",
           "-F", str(HERE / "test.f")]
    subprocess.run(cmd, cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    return obj / "Vtb"


# ONE SIMULATION
def run_chunk(task):
    simulator, case, seed, trials, fc_hz, kind = task
    if simulator is None:
        rows, failures, _ = check.score(case)
        return case.name, rows, failures, "TEST PASSED" in (case / "sim.log").read_text()
    if case.exists():
        shutil.rmtree(case)
    case.mkdir(parents=True)
    started = time.time()
    gen.build(case, seed, trials, fc_hz, kind)
    built = time.time()
    with open(case / "sim.log", "w") as log:
        subprocess.run([str(simulator), f"+seed={seed}", "+verilator+rand+reset+2",
                        f"+verilator+seed+{seed}"], cwd=case, stdout=log, stderr=subprocess.STDOUT)
    passed = "TEST PASSED" in (case / "sim.log").read_text()
    rows, failures, lines = check.score(case)
    (case / "check.log").write_text("\n".join(lines + ["FAIL: " + f for f in failures]) + "\n")
    print(f"{case.name}: {trials} trials, stimulus {built - started:.0f} s, "
          f"simulation and check {time.time() - built:.0f} s, "
          f"{'bench passed' if passed else 'bench FAILED'}, {len(failures)} check failures",
          flush=True)
    return case.name, rows, failures, passed


# SUMMARY
def summary(rows, label):
    if not rows:
        return f"{label:<20} {0:>6}"
    errors = np.abs([row["error"] for row in rows])
    model = np.abs([row["model_error"] for row in rows])
    versus = np.abs([row["versus_model"] for row in rows])
    cycles = [row["cycles"] for row in rows]
    return (f"{label:<20} {len(rows):>6} {doppler_trials.fraction_within(errors):>8.3f} "
            f"{np.percentile(errors, 95):>8.1e} {errors.max():>8.1e} "
            f"{doppler_trials.fraction_within(model):>8.3f} {versus.max():>9.1e} "
            f"{np.mean(versus <= check.MODEL_BOUND):>8.3f} {max(cycles):>8}")


def main():
    parser = argparse.ArgumentParser(
        description="Doppler scale trials on the detector, ring and refinement pass in RTL")
    parser.add_argument("--trials", type=int, default=40, help="trials per point")
    parser.add_argument("--per-run", type=int, default=10, help="trials per simulation")
    parser.add_argument("--points", default="fc140k,fc10k,fc140k_two_path")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--build", default=str(ROOT / "build" / "doppler_refine"))
    parser.add_argument("--simulator", default="", help="an existing Vtb of this bench")
    parser.add_argument("--rescore", action="store_true",
                        help="check the simulations already in the build folder again")
    args = parser.parse_args()

    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    if args.rescore:
        simulator = None
    elif args.simulator:
        simulator = Path(args.simulator).resolve()
    else:
        simulator = build_simulator(build)
    tasks = []
    for index, name in enumerate(args.points.split(",")):
        fc_hz, kind = POINTS[name]
        for run, first in enumerate(range(0, args.trials, args.per_run)):
            count = min(args.per_run, args.trials - first)
            seed = args.seed * 1000 + index * 100 + run
            tasks.append((simulator, build / f"{name}_{run}", seed, count, fc_hz, kind))

    started = time.time()
    tables = {}
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.processes) as pool:
        for name, rows, failures, passed in pool.map(run_chunk, tasks):
            point = name.rsplit("_", 1)[0]
            tables.setdefault(point, []).extend(rows)
            failed += [f"{name} {failure}" for failure in failures]
            if not passed:
                failed.append(f"{name} bench failed, see sim.log")

    lines = [f"seed {args.seed}, {time.time() - started:.0f} s on {args.processes} processes",
             f"{'point':<20} {'trials':>6} {'within':>8} {'p95':>8} {'largest':>8} "
             f"{'model':>8} {'rtl-model':>9} {'agree':>8} {'cycles':>8}"]
    lines += [summary(rows, name) for name, rows in tables.items()]
    lines += ["", "failures:"] + [f"  {failure}" for failure in failed]
    text = "\n".join(lines)
    print(text)
    (build / "summary.txt").write_text(text + "\n")
    (build / "trials.json").write_text(json.dumps(tables, indent=1))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
