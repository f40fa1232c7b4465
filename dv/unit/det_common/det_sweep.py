#!/usr/bin/env python3
"""Long detector sweep outside CI: random packets against the NumPy reference.

Usage: python3 dv/unit/det_common/det_sweep.py [--trials N] [--first-seed S] [--long]
"""
import argparse
import pathlib
import subprocess
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent
sys.path.insert(0, str(HERE))
import det_cases  # noqa: E402
import det_model as dm  # noqa: E402


def build(out):
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "--x-initial", "unique", "--x-assign", "unique", "-CFLAGS", "-O1", "--build-jobs", "2",
           "--top-module", "tb", "-Mdir", str(out / "obj"), "-o", "Vtb",
           "-F", str(ROOT / "dv" / "unit" / "det_common" / "test.f")]
    subprocess.run(cmd, cwd=ROOT, check=True, stdout=subprocess.DEVNULL)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=40)
    parser.add_argument("--first-seed", type=int, default=100)
    parser.add_argument("--long", action="store_true", help="include 2,048 and 4,096-sample references")
    args = parser.parse_args()

    out = ROOT / "build" / "detector" / "sweep"
    out.mkdir(parents=True, exist_ok=True)
    build(out)
    lengths = (64, 128, 256, 512, 1024) + ((2048, 4096) if args.long else ())

    errors = []
    planted = []
    failed = []
    for seed in range(args.first_seed, args.first_seed + args.trials):
        events, truth, snr = det_cases.random_case(out, seed, lengths)
        sim = subprocess.run([str(out / "obj" / "Vtb"), f"+seed={seed}", "+verilator+rand+reset+2"],
                             cwd=out, capture_output=True, text=True)
        quiet = not events and "no detector event at all" in sim.stdout
        ok = (sim.returncode == 0 and "TEST PASSED" in sim.stdout) or quiet
        ok = ok and dm.check(out)
        if not ok:
            failed.append(seed)
        got = [line.split() for line in (out / "events.txt").read_text().split("\n") if line]
        for e, g in zip(events, got):
            if e[0] in ("pre", "post"):
                errors.append(abs(int(g[2], 16) / 256 - e[2]))
                if snr is None:
                    planted.append(abs(int(g[2], 16) / 256 - truth[0 if e[0] == "pre" else 1]))
    errors = np.array(errors)
    print(f"{args.trials} trials, {len(failed)} failed {failed}")
    if len(errors):
        print(f"peak time error against the reference: max {errors.max() * 256:.2f}/256, "
              f"95% {np.percentile(errors, 95) * 256:.2f}/256 sample over {len(errors)} peaks")
    if planted:
        planted = np.array(planted)
        print(f"clean peaks against the planted delay: max {planted.max() * 256:.2f}/256 sample "
              f"over {len(planted)} peaks")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
