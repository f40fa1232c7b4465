#!/usr/bin/env python3
"""A top-level test on the RTL and then with netlists in place of the block or of some units.

The netlists run in Verilator on a functional model of the ASAP7 cells that Yosys writes from the
Liberty cell functions, because Verilator has no sequential UDPs. Each swapped module keeps its
name through a stand-in in dv/gate/wrap, which takes the RTL's parameters and ports and
instantiates the netlist's top, renamed to <module>_netlist."""
import argparse
import filecmp
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import run_tests  # noqa: E402
from gate.run import block_netlist, defines_known  # noqa: E402

GATE = ROOT / "dv" / "gate"
LIBERTY = ("asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz",
           "asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz",
           "asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz",
           "asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz",
           "asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib")
TIMEOUT = 6 * 3600


def expand(path):
    """Source files of a -F file list, in order."""
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("+"):
            continue
        if line.startswith("-F"):
            files += expand((path.parent / line[2:].strip()).resolve())
        else:
            files.append((path.parent / line).resolve())
    return files


def cell_library(out, log):
    """Verilog of every cell that has a Liberty function, and the platform's empty cells. Clock
    gates and other cells without a function are left out, so a netlist that uses one fails to
    build."""
    home = os.environ.get("FLOW_HOME")
    if not home:
        raise SystemExit("gate: FLOW_HOME is not set")
    libs = pathlib.Path(home) / "platforms" / "asap7" / "lib" / "NLDM"
    plain = []
    for name in LIBERTY:
        source = libs / name
        if not source.exists():
            raise SystemExit(f"gate: {source} missing")
        target = out / name.removesuffix(".gz")
        if name.endswith(".gz"):
            subprocess.run(f"gzip -dc {source} > {target}", shell=True, check=True)
        else:
            shutil.copy(source, target)
        plain.append(target.name)
    cells = out / "asap7_cells.v"
    script = f"read_liberty -ignore_miss_func {' '.join(plain)}; write_verilog -noattr {cells.name}"
    if run_tests.run(["yosys", "-q", "-p", script], out, log, TIMEOUT) != 0 or not cells.exists():
        raise SystemExit("gate: the cell library could not be written")

    # Taps, fillers and decaps of a routed netlist have no function and come from the platform.
    return [cells, libs.parent.parent / "verilog" / "stdcell" / "empty.v"]


def renamed(design, netlists, out):
    """Copies of the netlists with the design's top module renamed for its stand-in."""
    copies = []
    found = False
    for index, path in enumerate(netlists):
        text = path.read_text()
        text, count = re.subn(rf"^module {design}\s*\(", f"module {design}_netlist(", text,
                              flags=re.M)
        found = found or count == 1
        copy = out / f"{design}_{index}.v"
        copy.write_text(text)
        copies.append(copy)
    if not found:
        raise SystemExit(f"gate: no module {design} in {' '.join(str(n) for n in netlists)}")
    return copies


def build(swaps, defines, out, log):
    """The top-level bench with every swapped module taken from its netlist."""
    out.mkdir(parents=True, exist_ok=True)
    cells = cell_library(out, log)
    rtl = expand(ROOT / "rtl" / "eu_uam_rx.f")
    sources, netlists = [], []
    if "eu_uam_rx" in swaps:
        # The whole block: the package alone is kept from the RTL.
        sources = [f for f in rtl if f.parent.name == "pkg" or f.name.endswith("_pkg.sv")]
    else:
        sources = [f for f in rtl if f.stem not in swaps]
    for design, files in swaps.items():
        sources.append(GATE / "wrap" / f"{design}.sv")
        netlists += renamed(design, files, out)
    cmd = ["verilator", *run_tests.VERILATOR_FLAGS, "-Mdir", str(out / "obj"), "-o", "Vtb",
           *[f"+define+{d}" for d in defines], *[str(s) for s in sources + netlists],
           *[str(c) for c in cells], "-F", "rtl/macros/macros.f", "-F", "dv/tb/tb.f", "+incdir+dv/top",
           "dv/top/bench/bench.sv"]
    if run_tests.run(cmd, ROOT, log, TIMEOUT) != 0:
        return None
    return out / "obj" / "Vtb"


def outputs_of(test_out):
    """The memory dumps named in dumps.txt, the interrupt log and the ring burst log."""
    names = ["irq.txt", "ring_bursts.txt"]
    for line in (test_out / "dumps.txt").read_text().splitlines():
        names += [word for word in line.split() if word.endswith(".hex")]
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", default="e2e_reduced", help="a test folder of dv/top")
    parser.add_argument("--gates", action="append", default=[],
                        help="MODULE=FILE[,FILE...], netlists that replace a module's RTL")
    parser.add_argument("--block-flow", help="FLOW_WORK of a block run, whose netlists replace it")
    parser.add_argument("-D", "--define", action="append", default=[])
    parser.add_argument("--build-dir", type=pathlib.Path, default=ROOT / "build" / "gates_top")
    args = parser.parse_args()

    swaps = {}
    if args.block_flow is not None:
        found = block_netlist(args.block_flow) if args.block_flow else []
        args.gates.append("eu_uam_rx=" + ",".join(map(str, found)))
    for item in args.gates:
        design, _, files = item.partition("=")
        paths = [pathlib.Path(f).resolve() for f in files.split(",") if f]
        missing = [p for p in paths if not p.exists()]
        if not (GATE / "wrap" / f"{design}.sv").exists():
            print(f"FAIL  {design} has no stand-in in dv/gate/wrap")
            print("0 passed, 1 failed")
            return 1
        if not paths or missing:
            where = " ".join(map(str, missing)) or args.block_flow or "no --block-flow given"
            print(f"FAIL  {design} no netlist ({where})")
            print("0 passed, 1 failed")
            return 1
        swaps[design] = paths
    if not swaps:
        print("FAIL  no netlist given")
        print("0 passed, 1 failed")
        return 1
    unknown = defines_known(args.define)
    if unknown:
        print(f"FAIL  no RTL file tests {' '.join(unknown)}")
        print("0 passed, 1 failed")
        return 1
    test_dir = ROOT / "dv" / "top" / args.test
    # The RTL run keeps only its last seed's dumps, against which the netlist's are compared.
    seeds = run_tests.seeds_of(test_dir)
    if not (test_dir / "bench").exists() or len(seeds) != 1:
        print(f"FAIL  {args.test} must be a test of the shared bench with one seed")
        print("0 passed, 1 failed")
        return 1
    build_dir = args.build_dir.resolve()
    defines = [f"+define+{d}" for d in args.define]

    # RTL
    name, ok, why = run_tests.run_test(test_dir, defines, TIMEOUT, build=build_dir / "rtl")
    print(f"{'PASS' if ok else 'FAIL':5} {name} RTL {why}".rstrip(), flush=True)
    if not ok:
        print("0 passed, 1 failed")
        return 1

    # NETLISTS
    out = build_dir / "gates" / args.test
    out.mkdir(parents=True, exist_ok=True)
    log = out / "run.log"
    log.write_text("")
    model = build(swaps, args.define, build_dir / "gates" / "model", log)
    if model is None:
        print(f"FAIL  {args.test} gates: build failed, see {log}")
        print("1 passed, 1 failed")
        return 1
    plusargs_file = test_dir / "plusargs"
    plusargs = plusargs_file.read_text().split() if plusargs_file.exists() else []
    failures = []
    for seed in seeds:
        why = run_tests.run_seed(test_dir, out, log, model, seed, plusargs, False, TIMEOUT)
        if why:
            failures.append(why)
            continue
        # The same seed gives the same stimulus and the netlist keeps every cycle, so every
        # output must equal the RTL's byte for byte.
        rtl_out = build_dir / "rtl" / args.test
        for dump in outputs_of(out):
            if not (rtl_out / dump).exists() or not filecmp.cmp(out / dump, rtl_out / dump, False):
                failures.append(f"{dump} differs from the RTL run, seed {seed}")
    swapped = " ".join(sorted(swaps))
    print(f"{'FAIL' if failures else 'PASS':5} {args.test} gates ({swapped}) {'; '.join(failures)}"
          .rstrip(), flush=True)
    print(f"1 passed, {1 if failures else 0} failed" if failures else "2 passed, 0 failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
