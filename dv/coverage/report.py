#!/usr/bin/env python3
import argparse
import collections
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import find_tests, read_known_issues, seeds_of  # noqa: E402
RTL = ROOT / "rtl"
FILE_LIST = RTL / "eu_uam_rx.f"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
THRESHOLD = 90.0
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
PROCEDURAL = re.compile(r"^\s*(always\w*|function|task)\b", re.M)
PACKAGE = re.compile(r"^\s*package\b", re.M)

Point = collections.namedtuple("Point", "file line column type kind lines")


# FILE LISTS
def shipped_files(file_list):
    files = []
    for entry in file_list.read_text().split():
        if entry.startswith("//"):
            continue
        if entry in ("-F", "-f"):
            continue
        path = (file_list.parent / entry).resolve()
        if path.suffix == ".f":
            files += shipped_files(path)
        elif path.suffix in (".sv", ".svh", ".v"):
            files.append(path)
    return list(dict.fromkeys(files))


def unit_of(path):
    return path.relative_to(RTL).parts[0]


def expected_runs(build, selected=()):
    """Every simulation of the CI test set, which is the set that make coverage runs, or of the
    tests whose names match one of the selected patterns, with the verdict run_tests.py gave it."""
    runs = []
    for folder in find_tests(list(selected)):
        record = build / folder.name / "verdicts.txt"
        verdicts = dict(line.split() for line in record.read_text().splitlines()
                        if line.strip()) if record.exists() else {}
        for seed in seeds_of(folder):
            runs.append((folder.name, seed, verdicts.get(seed),
                         build / folder.name / f"coverage_{seed}.dat"))
    return runs


# COVERAGE DATABASE
def merge(data_files, merged):
    merged.parent.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator_coverage", "--write", str(merged), *map(str, data_files)]
    proc = subprocess.run(cmd, capture_output=True, text=True)
    if proc.returncode != 0 or not merged.exists():
        sys.stderr.write(proc.stdout + proc.stderr)
        return False
    return True


def read_points(merged):
    counts = collections.Counter()
    record = re.compile(r"^C '(.*)' (\d+)$")
    for text in merged.read_text(errors="replace").splitlines():
        match = record.match(text)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        # Builds name their sources relative to the tree.
        path = pathlib.Path(os.path.realpath(ROOT / fields.get("f", "")))
        # The span lists the statement lines of the point, as "50-52,55". An implicit else has none.
        lines = []
        for part in filter(None, fields.get("S", "").split(",")):
            bounds = part.split("-")
            lines += range(int(bounds[0]), int(bounds[-1]) + 1)

        # Points of one source line from different instances and parameter sets are summed.
        point = Point(path, int(fields.get("l", 0)), int(fields.get("n", 0)), fields.get("t", ""),
                      fields.get("o", ""), tuple(lines))
        counts[point] += int(match.group(2))
    return counts


# EXCLUSIONS
def guarded_lines(text):
    """Lines between `ifndef SYNTHESIS and its `else or `endif."""
    lines = set()
    depth = 0
    inside = False
    for number, line in enumerate(text.splitlines(), 1):
        word = line.strip()
        if word.startswith("`ifndef SYNTHESIS") and not inside:
            inside = True
            depth = 0
            continue
        if inside:
            if word.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif word.startswith("`endif") or (word.startswith("`else") and depth == 0):
                if depth == 0:
                    inside = False
                    continue
                depth -= 1
            lines.add(number)
    return lines


def function_lines(text, name):
    lines = set()
    inside = False
    for number, line in enumerate(text.splitlines(), 1):
        if re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", line):
            inside = True
        if inside:
            lines.add(number)
            if re.search(r"\bendfunction\b", line):
                inside = False
    return lines


def read_exclusions(path):
    """Each rule is 'file:where reason', where is N, N-M, /regex/, function:name or SYNTHESIS."""
    rules = []
    problems = []
    if not path.exists():
        return rules, problems
    pattern = re.compile(r"^(\S+?):(/.*?/|\S+)\s+(.*)$")
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{path.name}:{number}"
        match = pattern.match(text)
        if not match or len(match.group(3).split()) < 4:
            problems.append(f"{where}: needs 'file:location reason' with a reason")
            continue
        source = (ROOT / match.group(1)).resolve()
        if not source.exists():
            problems.append(f"{where}: no file {match.group(1)}")
            continue
        location = match.group(2)
        source_text = source.read_text(errors="replace")
        if location == "SYNTHESIS":
            lines = guarded_lines(source_text)
        elif location.startswith("function:"):
            lines = function_lines(source_text, location.split(":", 1)[1])
        elif location.startswith("/"):
            regex = re.compile(location[1:-1])
            lines = {n for n, line in enumerate(source_text.splitlines(), 1) if regex.search(line)}
        elif re.fullmatch(r"\d+(-\d+)?", location):
            bounds = [int(b) for b in location.split("-")]
            lines = set(range(bounds[0], bounds[-1] + 1))
        else:
            problems.append(f"{where}: unknown location {location}")
            continue
        rules.append({"file": source, "lines": lines, "reason": match.group(3),
                      "where": where, "used": 0, "hits": 0, "may_run": location == "SYNTHESIS"})
    return rules, problems


def excluded(point, rules):
    for rule in rules:
        if point.file == rule["file"] and point.line in rule["lines"]:
            return rule
    return None


# FIGURES
def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for n in numbers:
        if spans and n == spans[-1][1] + 1:
            spans[-1][1] = n
        else:
            spans.append([n, n])
    return spans


def measure(points):
    """Return per-file line and branch tallies from the points of the shipped RTL."""
    files = collections.defaultdict(lambda: {"lines": {}, "branches": {}, "starts": {}})
    for point, count in points.items():
        entry = files[point.file]
        for line in point.lines:
            entry["lines"][line] = entry["lines"].get(line, 0) + count
        if point.kind in BRANCH_KINDS:
            key = (point.line, point.column, point.kind)
            entry["branches"][key] = entry["branches"].get(key, 0) + count
            entry["starts"][key] = point.lines[0] if point.lines else point.line
    return files


SOURCES = {}


def returns_on(path, line):
    """True if the source line holds a return, whose point Verilator 5.052 never counts."""
    if path not in SOURCES:
        SOURCES[path] = path.read_text(errors="replace").splitlines()
    text = SOURCES[path][line - 1] if 0 < line <= len(SOURCES[path]) else ""
    return re.search(r"\breturn\b", text) is not None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", type=pathlib.Path, default=ROOT / "build" / "tests",
                        help="folder with one build folder per test, as given to run_tests.py")
    parser.add_argument("--out", type=pathlib.Path, default=ROOT / "build" / "coverage_report")
    parser.add_argument("--exclusions", type=pathlib.Path, default=EXCLUSIONS)
    parser.add_argument("--gaps", type=int, default=5, help="uncovered areas listed per unit")
    parser.add_argument("--annotate", action="store_true", help="also write annotated sources")
    parser.add_argument("select", nargs="*",
                        help="regular expressions on test names, as for run_tests.py; all by default")
    parser.add_argument("--unit", action="append", default=[],
                        help="score only this unit (a folder under rtl/), repeatable")
    args = parser.parse_args()
    build = args.build_dir.resolve()
    out = args.out.resolve()
    passed = 0
    failed = 0

    # COVERAGE FILES
    # Only runs that passed are counted. A KNOWN or failed run is listed and left out, because
    # its verdict says nothing about what it reached.
    runs = expected_runs(build, args.select)
    known = read_known_issues()
    present = []
    for name, seed, verdict, path in runs:
        if verdict is None:
            print(f"FAIL  {name} seed {seed}: no verdict from run_tests.py")
            failed += 1
        elif verdict != "PASS":
            print(f"{verdict:5} {name} seed {seed}: not counted")
        elif not path.exists():
            print(f"FAIL  {name} seed {seed}: passed but wrote no coverage data")
            failed += 1
        else:
            present.append(path)
    print(f"{len(present)} of {len(runs)} simulations passed and are counted")
    if not present:
        print(f"{passed} passed, {failed + 1} failed")
        return 1

    merged = out / "merged.dat"
    if not merge(present, merged):
        print("verilator_coverage could not merge the data")
        print(f"{passed} passed, {failed + 1} failed")
        return 1
    points = read_points(merged)

    # RESTRICT TO THE SHIPPED RTL
    shipped = shipped_files(FILE_LIST)
    shipped_set = set(shipped)
    rules, problems = read_exclusions(args.exclusions)
    # Rules of units left out of the score cannot match, because their tests were not selected.
    if args.unit:
        rules = [rule for rule in rules if unit_of(rule["file"]) in args.unit]
    for problem in problems:
        print(f"FAIL  {problem}")
    failed += len(problems)

    rtl_points = collections.Counter()
    user_points = collections.Counter()
    excluded_count = collections.Counter()
    for point, count in points.items():
        if point.type == "user":
            user_points[point] += count
        if point.file not in shipped_set or point.type == "user":
            continue
        rule = excluded(point, rules)
        if rule:
            rule["used"] += 1
            rule["hits"] += count
            excluded_count[unit_of(point.file)] += 1
            continue
        rtl_points[point] += count
    # Apart from assertion-only regions, an exclusion is for code that cannot run, so a hit means
    # the rule is stale or wrong.
    for rule in rules:
        if not rule["used"]:
            print(f"FAIL  {rule['where']}: exclusion matches no coverage point")
            failed += 1
        elif rule["hits"] and not rule["may_run"]:
            print(f"FAIL  {rule['where']}: excluded code ran {rule['hits']} times")
            failed += 1

    files = measure(rtl_points)
    units = collections.OrderedDict()
    for path in shipped:
        if args.unit and unit_of(path) not in args.unit:
            continue
        units.setdefault(unit_of(path), []).append(path)

    # PER UNIT
    print()
    print(f"{'unit':10} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8} {'excl':>5}"
          f" {'ret':>4}  result")
    total = collections.Counter()
    gaps = {}
    for unit, paths in units.items():
        tally = collections.Counter()
        unmeasured = []
        packages = []
        holes = []
        for path in paths:
            entry = files.get(path)
            if entry is None:
                # Package functions called only from assignments get no points, so such a
                # package is listed and not scored.
                text = path.read_text(errors="replace")
                if PACKAGE.search(text):
                    packages.append(path)
                elif PROCEDURAL.search(text):
                    unmeasured.append(path)
                continue
            lines = entry["lines"]
            branches = entry["branches"]
            tally["lines"] += len(lines)
            tally["lines_hit"] += sum(1 for c in lines.values() if c)
            tally["branches"] += len(branches)
            tally["branches_hit"] += sum(1 for c in branches.values() if c)
            missed_lines = [n for n, c in lines.items() if not c]
            missed_branches = [key for key, c in branches.items() if not c]
            tally["returns"] += sum(1 for key in missed_branches
                                    if returns_on(path, entry["starts"][key]))
            for first, last in ranges(missed_lines):
                branch_misses = sum(1 for key in missed_branches if first <= key[0] <= last)
                holes.append((last - first + 1, branch_misses, path, first, last))
            covered_lines = {n for n, c in lines.items() if c}
            for key in missed_branches:
                if key[0] in covered_lines:
                    holes.append((0, 1, path, key[0], key[0], key[2]))
        total.update(tally)
        line_pct = percent(tally["lines_hit"], tally["lines"])
        branch_pct = percent(tally["branches_hit"], tally["branches"])
        if not tally["lines"] and not unmeasured and packages:
            print(f"{unit:10} {'packages only, not instrumented':>44}")
            continue
        ok = (tally["lines"] > 0 and not unmeasured
              and line_pct >= THRESHOLD and branch_pct >= THRESHOLD)
        listed = not ok and f"coverage_{unit}" in known
        passed += ok
        failed += not ok and not listed
        lines_text = f"{tally['lines_hit']}/{tally['lines']}"
        branches_text = f"{tally['branches_hit']}/{tally['branches']}"
        print(f"{unit:10} {lines_text:>13} {line_pct:6.1f}% {branches_text:>13} {branch_pct:7.1f}%"
              f" {excluded_count[unit]:>5} {tally['returns']:>4}  {'PASS' if ok else ('KNOWN' if listed else 'FAIL')}")
        for path in unmeasured:
            print(f"           no coverage points in {path.relative_to(ROOT)}")
        for path in packages:
            print(f"           package, not instrumented: {path.relative_to(ROOT)}")
        gaps[unit] = sorted(holes, key=lambda hole: (-hole[0], -hole[1]))
    line_pct = percent(total["lines_hit"], total["lines"])
    branch_pct = percent(total["branches_hit"], total["branches"])
    lines_text = f"{total['lines_hit']}/{total['lines']}"
    branches_text = f"{total['branches_hit']}/{total['branches']}"
    print(f"{'total':10} {lines_text:>13} {line_pct:6.1f}% {branches_text:>13} {branch_pct:7.1f}%"
          f" {sum(excluded_count.values()):>5} {total['returns']:>4}")
    print("ret: missed branch arms on a return statement, which Verilator 5.052 never counts;"
          " they stay in the figures")

    # LARGEST GAPS
    print()
    print("largest uncovered areas (lines, branches, place)")
    for unit, holes in gaps.items():
        for hole in holes[:args.gaps]:
            size, branch_misses, path, first, last = hole[:5]
            place = f"{path.relative_to(ROOT)}:{first}" + (f"-{last}" if last != first else "")
            kind = f" {hole[5]} arm" if len(hole) > 5 else ""
            if returns_on(path, first) or returns_on(path, last):
                kind += " (return)"
            print(f"  {unit:10} {size:4} {branch_misses:4}  {place}{kind}")
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "uncovered.txt", "w") as listing:
        for unit, holes in gaps.items():
            for hole in holes:
                size, branch_misses, path, first, last = hole[:5]
                kind = f" {hole[5]}" if len(hole) > 5 else ""
                if returns_on(path, first) or returns_on(path, last):
                    kind += " return"
                listing.write(f"{unit} {path.relative_to(ROOT)}:{first}-{last} lines {size}"
                              f" branches {branch_misses}{kind}\n")

    # USER COVER POINTS
    print()
    # A cover point is named by its label, and a missed one listed in the known issues under that
    # label is reported as known instead of failing. A listed point that a passed run hits fails,
    # so that its line is removed.
    top_selected = any(folder.parent.name == "top" for folder in find_tests(args.select))
    if not top_selected:
        print("cover points not checked: only top-level builds count them, and none was selected")
    elif user_points:
        print("cover points, hits in passed runs only")
        for point, count in sorted(user_points.items(), key=lambda item: item[0].kind):
            ok = count > 0
            listed = point.kind in known
            passed += ok and not listed
            failed += ok == listed
            tag = ("FAIL" if listed else "PASS") if ok else ("KNOWN" if listed else "FAIL")
            note = ", listed in dv/known_issues.txt" if listed else ""
            print(f"{tag:5} {point.kind} hit {count}{note}")
    else:
        print("FAIL  no user cover points (covergroup or cover property) in the coverage database")
        failed += 1

    if args.annotate:
        subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"),
                        "--annotate-min", "1", str(merged)], check=False)

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
