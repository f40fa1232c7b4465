#!/usr/bin/env python3
import pathlib
import subprocess
import sys

import numpy as np

import rs_model

ROOT = rs_model.ROOT
# Every rs_* test runs on this bench, so the binary that the tests built serves here. Run one
# test first.
BENCH = ROOT / "build" / "tests" / "rs_common" / "obj" / "Vtb"
OUT = ROOT / "build" / "resampler" / "sweep"
ONE = rs_model.ONE

CASES = {
    "n8192_osr2_t16": dict(n_log2=13, lg=1000, taps=16, osr_log2=1, nblk=1, ring_log2=16,
                           rs_step=round(2 * 1.0099 * ONE), cd_step=0x0765_4321),
    "n8192_osr4_t64": dict(n_log2=13, lg=2047, taps=64, osr_log2=2, nblk=1, ring_log2=17,
                           rs_step=round(4 * 0.9901 * ONE), cd_step=-0x1234_5678),
    "n128_t1": dict(n_log2=7, lg=3, taps=1, osr_log2=1, nblk=3, rs_step=round(2 * 1.003 * ONE)),
    "n2048_t64_blocks": dict(n_log2=11, lg=200, taps=64, osr_log2=1, nblk=3, ring_log2=16,
                             rs_step=round(2 * 1.0043 * ONE), cd_step=0x0234_5678),
}


def run(name, fields):
    work = OUT / name
    work.mkdir(parents=True, exist_ok=True)
    case = rs_model.Case(rs_start=(40000 << 32) + 0x1357_9BDF, t_pre=39900 << 8, **fields)
    count = case.count * case.nblk
    per_block = case.count * 2 * case.taps + 2000
    _, _, _, _, expect = rs_model.write_case(work, case)
    sim = subprocess.run([str(BENCH), "+seed=1", f"+watchdog_cycles={per_block * case.nblk * 4}"],
                         cwd=work, capture_output=True, text=True)
    (work / "sim.log").write_text(sim.stdout + sim.stderr)
    if "TEST PASSED" not in sim.stdout:
        return [f"{name}: simulation failed, see {work / 'sim.log'}"]
    for line in sim.stdout.splitlines():
        if line.startswith("block"):
            print(f"{name}: {line}")
    dump = rs_model.read_outputs(work, case)
    labels = list(range(case.nblk))
    failures = rs_model.compare(case, expect, dump, labels)
    failures += rs_model.check_positions(work, case, labels)
    print(f"{name}: {count} outputs per channel checked")
    return [f"{name}: {f}" for f in failures]


def main():
    if not BENCH.exists():
        print(f"{BENCH} missing, run an rs_ test first")
        return 1
    selected = sys.argv[1:] or list(CASES)
    failures = []
    for name in selected:
        failures += run(name, CASES[name])
    return rs_model.finish(failures)


if __name__ == "__main__":
    sys.exit(main())
