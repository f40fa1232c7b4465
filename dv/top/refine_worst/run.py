#!/usr/bin/env python3
"""refine_worst, built and run as dv/run_tests.py runs the others, outside CI."""
import argparse
import pathlib
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import run_tests  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--timeout", type=int, default=6 * 3600)
    parser.add_argument("--build-dir", type=pathlib.Path, default=ROOT / "build" / "refine_worst")
    args = parser.parse_args()
    start = time.time()
    _, ok, why = run_tests.run_test(HERE / "long", [], args.timeout, build=args.build_dir.resolve())
    print(f"{'PASS' if ok else 'FAIL':5} refine_worst {why} ({time.time() - start:.0f} s)".rstrip())
    print(f"{int(ok)} passed, {int(not ok)} failed")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
