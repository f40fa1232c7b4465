#!/usr/bin/env python3
"""Gate-level reset checks of synthesized and routed netlists in Icarus Verilog."""
import argparse
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
GATE = ROOT / "dv" / "gate"

# Bench, its top module, and the RTL file lists under rtl/ for the run on the RTL.
BENCHES = {
    "eu_ring_wr": ("ring_wr_tb.sv", "ring_wr_tb", ["common/common.f", "ring/ring.f"]),
    "eu_axi_mgr": ("axi_mgr_tb.sv", "axi_mgr_tb", ["common/common.f", "axi/axi.f"]),
    "eu_regs": ("regs_tb.sv", "regs_tb", ["common/common.f", "regs/regs.f"]),
    "eu_uam_rx": ("block_tb.sv", "block_tb", ["eu_uam_rx.f"]),
}

KINDS = ("unknown", "reset", "result")

VERILATOR_FLAGS = ["--binary", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "--x-initial", "unique", "--x-assign", "unique", "-CFLAGS", "-O1",
                   "--build-jobs", "1"]

# Netlists of a run of syn/run_flow.sh, routed first. The route stage ends at 5_route.odb, whose
# netlist the runner writes with OpenROAD.
STAGES = ("6_final.v", "5_route.odb", "1_2_yosys.v")

TIMEOUT = 3600

# Icarus 13 took 5.3 GB to compile the 58 MB netlist of eu_omp, about 92 bytes for every byte of
# netlist text, and its run took 2.0 GB.
COMPILE_BYTES_PER_BYTE = 95


def flow_netlist(folders, unit):
    """The latest netlist of a unit in any of the flow folders."""
    for stage in STAGES:
        for folder in folders:
            path = pathlib.Path(folder) / unit / "results" / "asap7" / unit / "base" / stage
            if path.exists():
                return [path]
    return []


def written_netlist(path, out):
    """A netlist file for a flow result: the file itself, or the Verilog of a routed database."""
    if path.suffix != ".odb":
        return path
    if not shutil.which("openroad"):
        return None
    netlist = out / f"{path.stem}.v"
    script = out / "write_netlist.tcl"
    script.write_text(f"read_db {path}\nwrite_verilog {netlist}\n")
    rc, _ = run(["openroad", "-no_init", "-exit", str(script)], out / "openroad.log", out)
    return netlist if rc == 0 and netlist.exists() else None


def block_netlist(folder):
    """The linked block, or the top's glue netlist and every unit netlist of a run by parts."""
    folder = pathlib.Path(folder)
    linked = flow_netlist([folder], "eu_uam_rx")
    if linked:
        return linked
    glue = folder / "eu_uam_rx" / "results" / "asap7" / "eu_uam_rx" / "glue" / "1_2_yosys.v"
    units = sorted(folder.glob("*/results/asap7/*/base/1_2_yosys.v"))
    units = [u for u in units if u.parent.parent.name != "eu_uam_rx"]
    return [glue, *units] if glue.exists() and units else []


def icarus_package(out):
    """eu_pkg without its configuration values, whose assignment patterns Icarus cannot parse.
    The benches only need the port structs."""
    text = (ROOT / "rtl" / "pkg" / "eu_pkg.sv").read_text()
    text, count = re.subn(r"localparam\s+eu_cfg_t\s+\w+\s*=\s*'\{.*?\};", "", text, flags=re.S)
    if count == 0:
        raise SystemExit("gate: no configuration value found in eu_pkg")
    # The default is derived from the full value, so it goes with it.
    text = re.sub(r"localparam\s+eu_cfg_t\s+\w+\s*=\s*[^';]*;", "", text)
    path = out / "eu_pkg_icarus.sv"
    path.write_text(text)
    return path


# Enables of each macro kind, each with the address it qualifies.
MACRO_PINS = {"fakeram": (("ce_in", "addr_in"),), "fakeregfile": (("ren_in", "raddr_in"),
                                                                   ("wen_in", "waddr_in"))}
MODULE = re.compile(r"^module (\\\S+|\w+)\s*\(")
INSTANCE = re.compile(r"^\s+(\\\S+|[A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_]\w*)\s*\(")


def macro_paths(netlists, top):
    """Hierarchical names under the bench's dut of every macro instance, with its kind, and the
    number of macro instances in the module bodies."""
    children = {}
    module = None
    for path in netlists:
        for line in path.read_text().splitlines():
            found = MODULE.match(line)
            if found:
                module = found.group(1)
                children[module] = []
            elif module and (found := INSTANCE.match(line)):
                children[module].append(found.groups())
    paths = []

    def walk(module, prefix):
        for kind, name in children.get(module, []):
            # an escaped identifier ends with a space
            step = prefix + "." + (name + " " if name.startswith("\\") else name)
            macro = next((m for m in MACRO_PINS if kind.startswith(m)), None)
            if macro:
                paths.append((step, macro))
            elif kind in children:
                walk(kind, step)

    walk(top, "dut")
    defined = sum(1 for kids in children.values() for kind, _ in kids
                  if any(kind.startswith(m) for m in MACRO_PINS))
    return paths, defined


def macro_checks(out, netlists, top):
    """gate_macros.svh: every macro enable known after reset, and its address known while it is
    set. The macro models read an unknown enable as low, which would hide it."""
    paths, defined = macro_paths(netlists, top) if netlists else ([], 0)
    lines = ["task automatic check_macros();"]
    for path, macro in paths:
        label = path.replace("\\", "").replace(" ", "")
        for enable, addr in MACRO_PINS[macro]:
            lines.append(f"  if (`GATE_UNKNOWN({path}.{enable}) || ({path}.{enable} === 1'b1 &&")
            lines.append(f"      `GATE_UNKNOWN({path}.{addr})))")
            lines.append(f'    report(KindUnknown, "{label} {enable} or {addr} unknown");')
    lines.append("endtask")
    (out / "gate_macros.svh").write_text("\n".join(lines) + "\n")
    return len(paths), defined


def defines_known(defines):
    """Every define asked for is one that rtl/ tests for, so that a build that asks for the
    reduced configuration cannot quietly build the full one."""
    text = "\n".join(path.read_text() for path in (ROOT / "rtl").rglob("*.sv"))
    return [d for d in defines if not re.search(rf"`ifn?def\s+{d.split('=')[0]}\b", text)]


def cell_models():
    home = os.environ.get("FLOW_HOME")
    if not home:
        raise SystemExit("gate: FLOW_HOME is not set, the ASAP7 cell models cannot be found")
    cells = pathlib.Path(home) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(cells.glob("asap7sc7p5t_*_RVT_*.v")) + [cells / "empty.v"]
    missing = [m for m in models if not m.exists()]
    if len(models) < 6 or missing:
        raise SystemExit(f"gate: ASAP7 cell models missing in {cells}")
    return models


def run(cmd, log, cwd):
    with open(log, "a") as out:
        out.write("$ " + " ".join(str(c) for c in cmd) + "\n")
        out.flush()
        try:
            proc = subprocess.run(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                  text=True, timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            out.write("TIMEOUT\n")
            return 124, ""
        out.write(proc.stdout)
    return proc.returncode, proc.stdout


def outcome(text, rc, name):
    """The kinds of error a bench run reported, or a reason the run cannot be read."""
    counts = re.search(r"^gate: errors unknown (\d+) reset (\d+) result (\d+)$", text, re.M)
    verdict = re.search(rf"^gate: (PASS|FAIL) {name}\b", text, re.M)
    if rc != 0 or not counts or not verdict:
        return None, f"run exit {rc} without a verdict"
    kinds = {kind for kind, count in zip(KINDS, counts.groups()) if int(count)}
    if (verdict.group(1) == "PASS") != (not kinds):
        return None, "verdict and error counts disagree"
    return kinds, ""


def first_lines(text):
    return "; ".join(re.findall(r"^gate: (?!errors|PASS|FAIL|\d+ samples).*$", text, re.M)[:3])


def check_rtl(name, out, defines):
    """The bench on the RTL in Verilator, whose flops start from random values, not X."""
    bench, top, lists = BENCHES[name]
    out.mkdir(parents=True, exist_ok=True)
    log = out / "rtl.log"
    log.write_text("")
    macro_checks(out, [], "")
    files = []
    for path in lists:
        files += ["-F", str(ROOT / "rtl" / path)]
    rc, _ = run(["verilator", *VERILATOR_FLAGS, "--top-module", top, "-Mdir", str(out / "obj"),
                 "-o", "Vtb", *files, "-F", str(ROOT / "rtl" / "macros" / "macros.f"),
                 f"+incdir+{GATE}", f"+incdir+{out}", *[f"+define+{d}" for d in defines],
                 str(GATE / bench)],
                log, out)
    if rc != 0:
        return None, f"RTL build exit {rc}"
    rc, text = run([str(out / "obj" / "Vtb"), "+verilator+rand+reset+2"], log, out)
    kinds, why = outcome(text, rc, name)
    return kinds, why or first_lines(text)


def available_memory():
    for line in pathlib.Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) * 1024
    return 0


def check_netlist(name, netlists, out):
    """The bench on the netlists in Icarus, with and without reset. The run without reset must
    fail on an unknown value, which shows that the checks see the X state."""
    bench, top, _ = BENCHES[name]
    out.mkdir(parents=True, exist_ok=True)
    log = out / "run.log"
    log.write_text("")
    # A compile that would not fit is refused, so it cannot push the machine out of memory.
    needed = COMPILE_BYTES_PER_BYTE * sum(n.stat().st_size for n in netlists)
    if needed > available_memory():
        return None, (f"compile needs about {needed / 2**30:.0f} GB, "
                      f"{available_memory() / 2**30:.0f} GB available")
    reached, defined = macro_checks(out, netlists, name)
    if reached < defined:
        return None, f"{defined - reached} of {defined} macros not found under the top"
    sources = [icarus_package(out), GATE / bench, *netlists, *cell_models(),
               *sorted((ROOT / "rtl" / "macros").glob("*.sv"))]
    rc, text = run(["iverilog", "-g2012", "-o", "sim.vvp", "-s", top, "-I", str(GATE), "-I",
                    str(out), *[str(s) for s in sources]], log, out)
    if rc != 0:
        return None, f"compile exit {rc}"
    # A port of another width than the bench's struct means the netlist and eu_pkg disagree.
    widths = [line for line in text.splitlines() if re.search(r"[Pp]ort .* expects", line)]
    if widths:
        return None, "port width mismatch: " + widths[0].strip()

    rc, control = run(["vvp", "-n", "sim.vvp", "+no_reset"], log, out)
    kinds, why = outcome(control, rc, "without reset")
    if kinds is None or "unknown" not in kinds:
        return None, f"run without reset did not fail on an unknown value {why}".rstrip()

    rc, text = run(["vvp", "-n", "sim.vvp"], log, out)
    kinds, why = outcome(text, rc, name)
    samples = re.search(r"^gate: (\d+) samples checked after reset, (\d+) cycles$", text, re.M)
    if kinds is not None and not samples:
        return None, "no sample count"
    return kinds, why or first_lines(text) or f"{reached} macros watched"


def verdict(kinds, why, known, label):
    """PASS, KNOWN when every failing kind is listed in dv/known_issues.txt, or FAIL."""
    if kinds is None:
        return "FAIL", why
    unlisted = sorted(k for k in kinds if f"gate_{label}_{k}" not in known)
    stale = [k for k in KINDS if f"gate_{label}_{k}" in known and k not in kinds]
    note = why
    if stale:
        note = (note + "; " if note else "") + "listed but passed: " + " ".join(stale)
    if unlisted:
        return "FAIL", f"{' '.join(unlisted)} errors: {note}"
    if kinds:
        return "KNOWN", f"{' '.join(sorted(kinds))} errors as listed: {note}"
    return "PASS", note


def read_known():
    known = set()
    path = ROOT / "dv" / "known_issues.txt"
    for line in path.read_text().splitlines() if path.exists() else []:
        if line.strip() and not line.startswith("#"):
            known.add(line.split()[0])
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("designs", nargs="*", default=list(BENCHES),
                        help="designs to check, every one by default")
    parser.add_argument("--unit-flow", action="append", default=[],
                        help="FLOW_WORK of a full-size unit run, searched in order")
    parser.add_argument("--block-flow", help="FLOW_WORK of the reduced block run by parts")
    parser.add_argument("--netlist", action="append", default=[],
                        help="DESIGN=FILE[,FILE...], a netlist given by hand")
    parser.add_argument("--build-dir", type=pathlib.Path, default=ROOT / "build" / "gates")
    parser.add_argument("--block-define", action="append", default=[],
                        help="a define of the block's RTL build, EU_CFG_REDUCED when reduced")
    args = parser.parse_args()

    for tool in ("iverilog", "vvp", "verilator"):
        if not shutil.which(tool):
            print(f"gate: {tool} is not on PATH")
            print("0 passed, 1 failed")
            return 1

    given = {}
    for item in args.netlist:
        design, _, files = item.partition("=")
        given[design] = [pathlib.Path(f) for f in files.split(",") if f]
    known = read_known()
    unknown = defines_known(args.block_define)
    if unknown:
        print(f"FAIL  no RTL file tests {' '.join(unknown)}")
        print("0 passed, 1 failed")
        return 1

    failed = passed = 0
    for name in args.designs:
        if name not in BENCHES:
            print(f"FAIL  {name} no bench")
            failed += 1
            continue
        out = args.build_dir.resolve() / name

        # RTL first, so that a difference of the netlist shows as its own.
        defines = args.block_define if name == "eu_uam_rx" else []
        kinds, why = check_rtl(name, out / "rtl", defines)
        tag, note = verdict(kinds, why, known, f"rtl_{name}")
        print(f"{tag:5} {name} RTL {note}".rstrip(), flush=True)
        failed += tag == "FAIL"
        passed += tag == "PASS"

        if name in given:
            netlists = given[name]
        elif name == "eu_uam_rx":
            netlists = block_netlist(args.block_flow) if args.block_flow else []
        else:
            netlists = flow_netlist(args.unit_flow, name)
        missing = [n for n in netlists if not n.exists()]
        if not netlists or missing:
            where = " ".join(map(str, missing)) or " ".join(args.unit_flow) or "no folder given"
            if name == "eu_uam_rx":
                where = " ".join(map(str, missing)) or args.block_flow or "no --block-flow given"
            print(f"FAIL  {name} no netlist ({where})")
            failed += 1
            continue
        (out / "gates").mkdir(parents=True, exist_ok=True)
        netlists = [written_netlist(n, out / "gates") for n in netlists]
        if None in netlists:
            print(f"FAIL  {name} the routed netlist could not be written, see openroad.log")
            failed += 1
            continue
        kinds, why = check_netlist(name, netlists, out / "gates")
        tag, note = verdict(kinds, why, known, name)
        stage = netlists[0].name if len(netlists) == 1 else f"{len(netlists)} netlists"
        print(f"{tag:5} {name} {stage} {note}".rstrip(), flush=True)
        failed += tag == "FAIL"
        passed += tag == "PASS"

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
