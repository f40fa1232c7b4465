#!/usr/bin/env python3
"""Draw one-line RTL mutants once, and run each against its test on a copy of the tree."""
import argparse
import concurrent.futures
import csv
import fnmatch
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "state", "reason"]

# Units, their sources and the test that should catch a fault in them.
UNITS = {
    "common":   ("rtl/common", "common_"),
    "regs":     ("rtl/regs", "regs_"),
    "axi":      ("rtl/axi", "axi_mgr"),
    "dma":      ("rtl/dma", "dma_"),
    "capture":  ("rtl/capture", "capture_"),
    "ring":     ("rtl/ring", "ring_"),
    "detector": ("rtl/detector", "det_"),
    "jobseq":   ("rtl/jobseq", "seq_"),
    "fft":      ("rtl/fft", "fft_"),
    "resampler": ("rtl/resampler", "rs_"),
    "doprefine": ("rtl/doprefine", "dr_"),
    "cfo":      ("rtl/cfo", "cfo_"),
    "omp":      ("rtl/omp", "omp_"),
    "combiner": ("rtl/combiner", "comb_"),
}

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<=[\w\)\]] )<(?![<=])", "<="),
    (r"(?<=[\w\)\]] )>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=[\w\)\]] )\+(?= )", "-"),
    (r"(?<=[\w\)\]] )-(?= )", "+"),
    (r"(?<=[\w\)\]] )&(?= )", "|"),
    (r"(?<=[\w\)\]] )\|(?= )", "&"),
    (r"!(?=[\w\(])", ""),
    (r"~(?=[\w\(])", ""),
]

CONTROL_HINTS = re.compile(r"\b(if|case|state|valid|ready|busy|done|full|empty|last|start|grant|gnt|req)\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|input|output|assert|assume|cover|\$)")
# Reset branches, loop headers and elaboration-time arithmetic give no information as mutants.
SKIP_ANYWHERE = re.compile(r"rst_n|\bfor \(|\$sqrt|\$clog2|Macro|genvar|\bgenerate\b")


# The one test run against a mutant of each file; the unit's own test otherwise.
FILE_TESTS = {
    "eu_fifo.sv": "common_fifo", "eu_skid.sv": "common_skid", "eu_rr_arb.sv": "common_rr_arb",
    "eu_async_fifo.sv": "common_async_fifo", "eu_div.sv": "common_div", "eu_cordic.sv": "common_cordic",
    "eu_recip.sv": "common_recip", "eu_fp_add.sv": "common_fp_add", "eu_fp_mul.sv": "common_fp_mul",
    "eu_fp_rsqrt.sv": "common_fp_rsqrt", "eu_umul.sv": "common_fp_mul", "eu_ram_sp.sv": "common_ram",
    "eu_ram_1r1w.sv": "common_ram", "eu_ram_sp_macro.sv": "common_ram", "eu_ram_1r1w_macro.sv": "common_ram",
    "eu_sync.sv": "common_sync", "eu_rst_sync.sv": "common_sync", "eu_tbl_merge.sv": "rs_proto_tables",
    "eu_valid_pipe.sv": "common_cordic", "eu_tbl_wr_reg.sv": "det_tables",
    "eu_regs_check.sv": "regs_rules", "eu_regs_map.sv": "regs_map", "eu_regs.sv": "regs_commit",
    "eu_regs_pkg.sv": "regs_commit", "eu_dma_wram.sv": "dma_ring",
    "eu_comb_out.sv": "comb_modes", "eu_comb_slice.sv": "comb_modes",
    "eu_axi_mgr.sv": "axi_mgr",
    "eu_tdm_rx.sv": "capture_tdm", "eu_chan_health.sv": "capture_tdm", "eu_capture.sv": "capture_tdm",
    "eu_ddc.sv": "capture_ddc", "eu_cic_stage.sv": "capture_ddc", "eu_ddc_sin_rom.sv": "capture_ddc",
    "eu_ring_wr.sv": "ring_wr",
    "eu_det_align.sv": "det_paths", "eu_det_track.sv": "det_slots", "eu_detector.sv": "det_slots",
    "eu_doppler_est.sv": "seq_doppler", "eu_mul_serial.sv": "seq_doppler", "eu_claims.sv": "seq_claims",
    "eu_blk_sched.sv": "seq_sched", "eu_job_queue.sv": "seq_queue", "eu_job_seq.sv": "seq_queue",
    "eu_rs_fetch.sv": "rs_ring", "eu_rs_store.sv": "rs_poly", "eu_rs_core.sv": "rs_scale",
    "eu_resampler.sv": "rs_scale", "eu_cfo_wbuf.sv": "cfo_zp",
    "eu_dr_mac.sv": "dr_basic", "eu_dr_isqrt.sv": "dr_basic", "eu_dr_profile.sv": "dr_basic",
    "eu_dr_fine.sv": "dr_basic", "eu_dop_refine.sv": "dr_abort", "eu_dr_snap.sv": "dr_basic",
    "eu_dr_xcorr.sv": "dr_xcorr", "eu_dr_xrd.sv": "dr_xcorr", "eu_dr_xwr.sv": "dr_xcorr",
    "eu_dr_xmul.sv": "dr_xcorr", "eu_dr_xpow.sv": "dr_xcorr", "eu_regs_count.sv": "regs_drop",
    "eu_fft.sv": "fft_clients", "eu_fft_port.sv": "fft_clients", "eu_dr_xqueue.sv": "dr_xcorr",
    "eu_dr_pmem.sv": "dr_cycles", "eu_dr_psum.sv": "dr_basic", "eu_dr_align.sv": "dr_basic",
    "eu_dr_seq.sv": "dr_abort",
    "eu_det_issue.sv": "det_slots", "eu_det_decide.sv": "det_slots", "eu_det_event.sv": "det_slots",
    "eu_det_front.sv": "det_slots", "eu_det_metric.sv": "det_slots", "eu_det_fine.sv": "det_slots",
    "eu_det_pkg.sv": "det_slots", "eu_fft_share.sv": "cp_modes", "eu_rx_checks.sv": "cp_modes",
    "eu_omp_blk.sv": "omp_abort", "eu_omp_hbuf.sv": "omp_behav", "eu_omp_slices.sv": "omp_abort",
}
UNIT_TESTS = {
    "common": "common_fifo", "regs": "regs_commit", "axi": "axi_mgr", "dma": "dma_ring",
    "capture": "capture_ddc", "ring": "ring_wr", "detector": "det_pn", "jobseq": "seq_sched",
    "fft": "fft_snr", "resampler": "rs_scale", "doprefine": "dr_basic", "cfo": "cfo_zp",
    "omp": "omp_behav", "combiner": "comb_modes",
}


def test_for(unit, path):
    return FILE_TESTS.get(pathlib.Path(path).name, UNIT_TESTS[unit])


def candidate_lines(unit, files=None):
    folder = ROOT / UNITS[unit][0]
    lines = []
    for path in sorted(folder.glob("*.sv")):
        if files and not any(fnmatch.fnmatch(path.name, pattern) for pattern in files):
            continue
        in_assert = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if "ASSERTIONS" in text:
                in_assert = True
            if in_assert or SKIP.match(text) or SKIP_ANYWHERE.search(text) or not text.strip():
                continue
            code = text.split("//")[0]
            for pattern, _ in OPERATORS:
                if re.search(pattern, code):
                    kind = "control" if CONTROL_HINTS.search(code) else "data"
                    lines.append((str(path.relative_to(ROOT)), number, kind))
                    break
    return lines


def mutate(text):
    code, sep, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new_code = code[:match.start()] + replacement + code[match.end():]
            return new_code + sep + comment
    return None


def shuf(items, count, seed):
    """Pick count items with shuf, seeded so the draw can be repeated."""
    if not items or count <= 0:
        return []
    source = WORK / "shuf_seed"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed * 4096).encode())
    text = "\n".join(f"{f}\t{n}\t{k}" for f, n, k in items) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input=text, capture_output=True, text=True, check=True).stdout
    picked = []
    for line in out.splitlines():
        f, n, k = line.split("\t")
        picked.append((f, int(n), k))
    return picked


def load_table():
    if not TABLE.exists():
        return []
    with open(TABLE) as f:
        return list(csv.DictReader((line for line in f if not line.startswith("#")), delimiter="\t"))


def save_table(rows):
    with open(TABLE, "w", newline="") as f:
        f.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the tree and run against its test.\n")
        writer = csv.DictWriter(f, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def draw(args):
    rows = load_table()
    taken = {(r["file"], int(r["line"])) for r in rows}
    next_id = max([int(r["id"]) for r in rows] or [0]) + 1
    units = args.units or list(UNITS)
    per_unit = {}
    share = args.count // len(units)
    extra = args.count - share * len(units)
    for i, unit in enumerate(units):
        per_unit[unit] = share + (1 if i < extra else 0)
    # Without --control every unit rounds its control half up.
    control_share = {unit: (per_unit[unit] + 1) // 2 for unit in units}
    if args.control is not None:
        left = args.control
        for i, unit in enumerate(units):
            control_share[unit] = min(per_unit[unit], -(-left // (len(units) - i)))
            left -= control_share[unit]
    for unit in units:
        lines = [c for c in candidate_lines(unit, args.files) if (c[0], c[1]) not in taken]
        control = [c for c in lines if c[2] == "control"]
        data = [c for c in lines if c[2] == "data"]
        want = per_unit[unit]
        picked = shuf(control, control_share[unit], f"{args.seed}-{unit}-c")
        picked += shuf(data, want - len(picked), f"{args.seed}-{unit}-d")
        if len(picked) < want:
            picked += shuf([c for c in control if c not in picked], want - len(picked), f"{args.seed}-{unit}-x")
        for f, n, kind in picked:
            old = (ROOT / f).read_text().splitlines()[n - 1]
            new = mutate(old)
            if new is None:
                continue
            rows.append({"id": str(next_id), "unit": unit, "kind": kind, "file": f, "line": str(n),
                         "old": old.strip(), "new": new.strip(), "test": "^" + test_for(unit, f) + "$",
                         "state": "pending", "reason": ""})
            next_id += 1
    save_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")
    return 0


def apply_copy(row):
    dest = WORK / f"m{row['id']}"
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for item in ("rtl", "dv", "scripts"):
        shutil.copytree(ROOT / item, dest / item, ignore=shutil.ignore_patterns("__pycache__"))
    target = dest / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return dest


def run_one(row, timeout):
    dest = apply_copy(row)
    if dest is None:
        return row, "gone", "line no longer matches"
    # The copy compiles through the main tree's cache, so only the mutated parts are rebuilt.
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    # The copy builds with the flags of the CI tests, coverage included, so it shares their cache.
    proc = subprocess.run([sys.executable, str(dest / "dv" / "run_tests.py"), "-j", "1",
                           "--coverage", "--first-failure", "--timeout", str(timeout), row["test"]],
                          capture_output=True, text=True, env=env)
    out = proc.stdout
    (dest / "run.log").write_text(out + proc.stderr)
    if "build failed" in out:
        return row, "nobuild", "mutant does not build"
    # A wall-clock time-out decides nothing: only the testbench's own checks, its cycle watchdog
    # among them, can kill a mutant.
    if re.search(r"exit 124|TIMEOUT", out):
        return row, "undecided", "wall-clock time-out"
    if proc.returncode != 0:
        return row, "killed", ""
    return row, "survived", ""


def run(args):
    rows = load_table()
    if not rows:
        print("no mutant table")
        print("0 passed, 1 failed")
        return 1
    active = [r for r in rows if r["state"] in ("active", "killed", "survived")]
    waived = [r for r in rows if r["state"] == "waived"]
    killed = 0
    survived = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, r, args.timeout) for r in active]
        for fut in concurrent.futures.as_completed(futures):
            row, result, why = fut.result()
            print(f"{result:9} m{row['id']} {row['unit']} {row['file']}:{row['line']} {why}".rstrip(), flush=True)
            if result == "killed":
                killed += 1
            elif result in ("survived", "undecided"):
                survived.append(row["id"])
            else:
                print(f"m{row['id']} must leave the table: {why}")
    pending = [r for r in rows if r["state"] == "pending"]
    equivalent = [r for r in rows if r["state"] == "equivalent"]
    print(f"{len(pending)} rows wait for their unit's tests, {len(equivalent)} proved equivalent,"
          f" {len(waived)} waived")
    print(f"{killed} passed, {len(survived)} failed")
    return 1 if survived else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", default="eu")
    d.add_argument("--control", type=int, help="control rows in the whole draw")
    d.add_argument("--files", type=lambda text: text.split(","), metavar="NAME,...",
                   help="draw only in files whose name matches one of these patterns")
    d.add_argument("units", nargs="*")
    r = sub.add_parser("run")
    r.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    r.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
