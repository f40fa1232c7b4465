#!/usr/bin/env python3
"""Top-level tests too long for CI, built and run as dv/run_tests.py runs the others."""
import argparse
import pathlib
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import run_tests  # noqa: E402


def main():
    tests = sorted(p.parent.name for p in HERE.glob("*/tb.sv"))
    parser = argparse.ArgumentParser()
    parser.add_argument("select", nargs="*", help=f"tests to run, all by default: {' '.join(tests)}")
    parser.add_argument("--timeout", type=int, default=4 * 3600)
    parser.add_argument("--build-dir", type=pathlib.Path, default=ROOT / "build" / "long")
    args = parser.parse_args()

    unknown = [name for name in args.select if name not in tests]
    if unknown:
        parser.error(f"no such test: {' '.join(unknown)}")

    failed = 0
    for name in args.select or tests:
        start = time.time()
        _, ok, why = run_tests.run_test(HERE / name, [], args.timeout, build=args.build_dir.resolve())
        print(f"{'PASS' if ok else 'FAIL':5} {name} {why} ({time.time() - start:.0f} s)".rstrip(), flush=True)
        failed += not ok
    print(f"{len(args.select or tests) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
