#!/usr/bin/env python3
"""Cycles of one block at N = 8,192 with eight channels and the largest search, against
44 back-to-back transforms per channel. Kept out of CI for its run time of a few minutes."""
import argparse
import pathlib
import subprocess
import sys

import cfocase

ROOT = pathlib.Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "cfo" / "budget"

CASE = {
    "n_log2": 13, "lg": 1024, "cp": False, "k0": -1799, "dp_log2": 2, "pilots": 900, "edge": 300,
    "start": -2048, "step": 128, "count": 32, "refine": 12, "mask": 0xff,
    "cfo": 0.3, "snr": 30.0, "level": 0.5, "base": 0x3_0000_0000,
    "blocks": [(0, 0)],
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cfo", type=float, default=CASE["cfo"], help="offset in subcarriers")
    parser.add_argument("--snr", type=float, default=CASE["snr"], help="dB per channel")
    args = parser.parse_args()
    case = dict(CASE, cfo=args.cfo, snr=args.snr)
    BUILD.mkdir(parents=True, exist_ok=True)
    subprocess.run(["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
                    "-Wno-style", "-CFLAGS", "-O1", "--build-jobs", "1", "--top-module", "tb",
                    "-Mdir", str(BUILD / "obj"), "-o", "Vtb",
                    "-F", str(ROOT / "dv" / "unit" / "cfo_common" / "test.f")],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    cfocase.make_case(BUILD, args.seed, case)
    subprocess.run([str(BUILD / "obj" / "Vtb"), f"+seed={args.seed}", "+watchdog_cycles=20000000"],
                   cwd=BUILD, check=True)
    status = cfocase.check(BUILD, args.seed)
    n = 1 << CASE["n_log2"]
    budget = 44 * 8 * (1.75 * n + 100)
    line = next(l for l in (BUILD / "result.txt").read_text().splitlines() if l.startswith("block"))
    cycles = int(line.split()[3])
    print(f"N = {n}, 8 channels: {cycles} cycles, budget {budget:.0f} ({cycles / budget:.1%})")
    return status


if __name__ == "__main__":
    sys.exit(main())
