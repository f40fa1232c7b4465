#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]

# PROOFS
# A .sby file and its task, None for a file without tasks. Anything but a
# PASS from SymbiYosys, a timeout included, counts as a failure.
PROOFS = [
    ("fifo.sby", "flops_d4"),
    ("fifo.sby", "flops_d3"),
    ("fifo.sby", "ram_d4"),
    ("rr_arb.sby", "n4"),
    ("rr_arb.sby", "n9"),
    ("skid.sby", None),
    ("axi_mgr.sby", None),
    ("blk_sched.sby", None),
    ("ring_wr.sby", None),
]


def run_proof(sby_file, task, build_dir, timeout):
    name = sby_file[:-4] + (f"_{task}" if task else "")
    work = build_dir / name
    cmd = ["sby", "-f", "-d", str(work), sby_file]
    if task:
        cmd.append(task)
    start = time.monotonic()
    try:
        result = subprocess.run(cmd, cwd=HERE, capture_output=True, text=True, timeout=timeout)
        output = result.stdout + result.stderr
        status = "PASS" if result.returncode == 0 and "DONE (PASS" in output else None
        if status is None:
            match = re.search(r"DONE \((\w+)", output)
            status = match.group(1) if match else f"ERROR rc={result.returncode}"
    except subprocess.TimeoutExpired as timeout_error:
        output = (timeout_error.stdout or b"").decode(errors="replace")
        status = "TIMEOUT"
    seconds = time.monotonic() - start
    failed = [line.split("summary:", 1)[1].strip() for line in output.splitlines()
              if "failed assertion" in line and "summary:" in line]
    (build_dir / f"{name}.log").write_text(output)
    return name, status, seconds, failed


def main():
    parser = argparse.ArgumentParser(description="Run the SymbiYosys proofs.")
    parser.add_argument("pattern", nargs="?", default="", help="run proofs whose name matches")
    # The blk_sched proof takes about 140 s while the tests and mutants run beside it, and it
    # passed 240 s on a machine shared by two CI runs, so the limit leaves room for the load.
    parser.add_argument("--timeout", type=int, default=600, help="seconds per proof")
    parser.add_argument("--build", default=str(REPO / "build" / "formal"), help="work folder")
    args = parser.parse_args()

    build_dir = Path(args.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)

    passed = 0
    failed = 0
    for sby_file, task in PROOFS:
        name = sby_file[:-4] + (f"_{task}" if task else "")
        if not re.search(args.pattern, name):
            continue
        name, status, seconds, failures = run_proof(sby_file, task, build_dir, args.timeout)
        print(f"{name:20s} {status:8s} {seconds:6.1f} s", flush=True)
        for failure in failures:
            print(f"    {failure}")
        if status == "PASS":
            passed += 1
        else:
            failed += 1

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
