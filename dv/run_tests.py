#!/usr/bin/env python3
"""Build and run the self-checking tests under dv/unit and dv/top with Verilator."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "tests"

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-initial", "unique", "--x-assign", "unique",
    "-CFLAGS", "-O1", "--build-jobs", "1",
    "--top-module", "tb",
]

# Verilator 5.052 keeps the assertion-control queries of its run-time library out of line, and the
# top-level benches call them from every assertion in every cycle, about a quarter of their run
# time. Top-level builds therefore link with link-time optimization. A third of the calls then
# inline, and the rest go to copies made for their constant query, which halves that share at
# about the same build time.
LTO_FLAGS = "-O1 -finline-small-functions -finline-functions -fipa-cp -fipa-cp-clone -flto=1"
TOP_BUILD_FLAGS = ["-CFLAGS", LTO_FLAGS, "-LDFLAGS", LTO_FLAGS]

# Line coverage also carries the if, else and case points that the report counts as branches.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

# Instrumented top-level builds ran past the normal timeout on a loaded machine, so coverage runs
# get three times as long, to avoid a timeout that the plain run would not have.
COVERAGE_TIMEOUT_SCALE = 3


COVER_POINTS = ROOT / "dv" / "coverage" / "eu_cov_points.sv"


def top_lines_only(out):
    """Write a Verilator configuration that leaves line coverage on in rtl/top alone."""
    config = out / "top_lines_only.vlt"
    folders = sorted(p.name for p in (ROOT / "rtl").iterdir() if p.is_dir() and p.name != "top")
    text = ["`verilator_config"]
    text += [f'coverage_off -file "*/rtl/{folder}/*"' for folder in folders]
    # Test files are named by folder and suffix, because the paths of RTL files run through dv/.
    # A shared bench reaches the models through dv/top/bench/../../tb, so they are named by
    # their own prefix as well.
    text += ['coverage_off -file "*/dv/tb/*"', 'coverage_off -file "*/tb/eu_tb_*"',
             'coverage_off -file "*verilated_std.sv"', 'coverage_off -file "*/dv/coverage/*"',
             'coverage_off -file "*/tb.sv"', 'coverage_off -file "*/bench.sv"',
             'coverage_off -file "*.svh"']
    config.write_text("\n".join(text) + "\n")
    return config


def read_listing(name):
    """A listing of dv/ with one test a line, its name and then its reason."""
    listed = {}
    path = ROOT / "dv" / name
    for line in path.read_text().splitlines() if path.exists() else []:
        line = line.strip()
        if line and not line.startswith("#"):
            test, _, reason = line.partition(" ")
            listed[test] = reason.strip()
    return listed


def read_regress_only():
    """Tests that only make regress runs, each with the reason it stays out of CI."""
    return read_listing("regress_only.txt")


def find_tests(selected, regress=False):
    """Test folders: those with a testbench of their own, and those that name a shared bench.
    Without regress, the tests listed in dv/regress_only.txt are left out."""
    skipped = {} if regress else read_regress_only()
    tests = []
    for group in ("unit", "top"):
        folders = {p.parent for pattern in ("*/tb.sv", "*/bench")
                   for p in (ROOT / "dv" / group).glob(pattern)}
        for folder in sorted(folders):
            if folder.name in skipped:
                continue
            if selected and not any(re.search(s, folder.name) for s in selected):
                continue
            tests.append(folder)
    return tests


def seeds_of(test_dir, regress=False):
    """CI runs the seeds in seeds; make regress adds those in regress_seeds."""
    seeds = []
    for name in ("seeds", "regress_seeds") if regress else ("seeds",):
        path = test_dir / name
        if path.exists():
            seeds += path.read_text().split()
    if not (test_dir / "seeds").exists():
        seeds = ["1"] + seeds
    return list(dict.fromkeys(seeds))


# Unit tests that run while the shared benches build, before the tests that wait for them.
UNITS_DURING_BENCH_BUILD = 24


def schedule(tests):
    """Longest first: one test per shared bench starts its build, then the top-level tests with
    their own testbench, then some unit tests while the benches build, then the other tests on
    the benches and the remaining unit tests."""
    first, waiting, own, units = [], [], [], []
    benches = set()
    for test in tests:
        bench = bench_of(test)
        if test.parent.name == "unit":
            units.append(test)
        elif bench == test:
            own.append(test)
        elif bench in benches:
            waiting.append(test)
        else:
            benches.add(bench)
            first.append(test)
    split = UNITS_DURING_BENCH_BUILD
    return first + own + units[:split] + waiting + units[split:]


def bench_of(test_dir):
    """The folder whose test.f builds the test: its own, or the shared bench in its bench file."""
    marker = test_dir / "bench"
    if marker.exists():
        return test_dir.parent / marker.read_text().strip()
    return test_dir


# Tests on one shared bench run on one model, built by whichever of them comes first.
BUILD_LOCKS = {}
BUILD_RESULTS = {}
LOCKS_GUARD = threading.Lock()


def read_known_issues():
    """Every line of dv/known_issues.txt by its first word, its key."""
    return read_listing("known_issues.txt")


def read_known_checks(every, regress_only):
    """Known failing checks as {(test, seed): {check: reason}}, the tests listed whole, and the
    problems of the listing.

    A test's line is keyed test/seed/check, with several checks of one seed separated by commas.
    A line keyed by a test name alone masks every failure of that test, so it is taken only for a
    test that CI does not run. Other keys (gate-level kinds, coverage units, cover points, sweep
    points) belong to other scripts."""
    checks, whole, problems = {}, {}, []
    for key, reason in read_known_issues().items():
        test, slash, rest = key.partition("/")
        seed, _, names = rest.partition("/")
        if not slash:
            if key in every and key not in regress_only:
                problems.append(f"{key} is a CI test and must be listed by seed and check")
            elif key in every:
                whole[key] = reason
            continue
        if test not in every:
            problems.append(f"{key} names no test folder")
        elif not seed or not names or "" in names.split(","):
            problems.append(f"{key} is not test/seed/check")
        else:
            listed = checks.setdefault((test, seed), {})
            listed.update((name, reason) for name in names.split(","))
    return checks, whole, problems


# Lines of a check script's verdict. A script that names its checks prints one failure line for
# each failing check and then the count of them.
CHECK_FAIL = re.compile(r"^CHECK FAIL (\S+): ", re.M)
CHECK_END = re.compile(r"^CHECK END (\d+) failed$", re.M)


# Processor seconds of every command, by test name, so the suite's cost is known in core-minutes
# whatever else the machine is doing.
CPU_SECONDS = {}
CPU_GUARD = threading.Lock()


# The Verilator run-time library and the unchanged parts of a mutant's model compile once per
# cache, so builds go through ccache where it is installed.
BUILD_ENV = dict(os.environ)
if shutil.which("ccache"):
    BUILD_ENV["OBJCACHE"] = "ccache"
    BUILD_ENV.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))

# Generators and checks get one BLAS thread each, because the pool already fills the cores. Idle
# OpenBLAS threads spin, and on a loaded machine they multiplied the processor time of the OMP
# reference in gen.py several times over.
for variable in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    BUILD_ENV.setdefault(variable, "1")


def run(cmd, cwd, log, timeout):
    with open(log, "a") as out:
        out.write("$ " + " ".join(str(c) for c in cmd) + "\n")
        out.flush()
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, env=BUILD_ENV)
        timer = threading.Timer(timeout, proc.kill)
        timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        expired = not timer.is_alive()
        timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
        with CPU_GUARD:
            key = log.parent.name
            CPU_SECONDS[key] = CPU_SECONDS.get(key, 0.0) + usage.ru_utime + usage.ru_stime
        if expired:
            out.write("TIMEOUT\n")
            return 124
    return proc.returncode


def write_cpu_seconds(path):
    """Rewritten after every test, so a run that is stopped still leaves its figures."""
    with CPU_GUARD:
        rows = sorted(CPU_SECONDS.items(), key=lambda item: -item[1])
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("".join(f"{name}\t{seconds:.1f}\n" for name, seconds in rows))


def relative(path):
    return os.path.relpath(path, ROOT)


def build_model(bench, build, extra_defines, timeout, coverage, log):
    """Build one Verilator model of a bench; its log is the test's, or build.log for a shared one."""
    obj = build / bench.name / "obj"
    if bench.name != log.parent.name:
        log = build / bench.name / "build.log"
        log.parent.mkdir(parents=True, exist_ok=True)
        log.write_text("")
    # Sources are named relative to the tree, so a mutant's copy of the tree generates the same
    # C++ for every unchanged part and its build hits the cache.
    cmd = ["verilator", *VERILATOR_FLAGS, "-Mdir", str(obj), "-o", "Vtb",
           "-F", relative(bench / "test.f"), *extra_defines]
    if bench.parent.name == "top":
        cmd += TOP_BUILD_FLAGS
    if coverage and bench.parent.name == "unit":
        cmd += COVERAGE_FLAGS
        timeout *= COVERAGE_TIMEOUT_SCALE
    elif coverage:
        # Line coverage of the whole block is too slow for CI, so top-level builds count the
        # test plan's cover points, and a bench marked coverage_lines also counts the lines of
        # the top-level file alone.
        cmd += ["--coverage-user", relative(COVER_POINTS)]
        if (bench / "coverage_lines").exists():
            cmd += ["--coverage-line", relative(top_lines_only(obj.parent))]
        timeout *= COVERAGE_TIMEOUT_SCALE
    return obj / "Vtb", run(cmd, ROOT, log, timeout) == 0


def run_test(test_dir, extra_defines, timeout, coverage=False, build=BUILD, regress=False,
             first_failure=False):
    """Build and run every seed of one test with no failure listed. Returns its name, whether it
    passed and why not."""
    name, verdict, why, _, _ = run_test_verdict(test_dir, extra_defines, timeout, coverage, build,
                                                regress, first_failure, {})
    return name, verdict == "PASS", why


def run_test_verdict(test_dir, extra_defines, timeout, coverage, build, regress, first_failure,
                     known):
    """Build and run every seed of one test. Returns its name, PASS, KNOWN or FAIL, the reason,
    the listed checks that passed and the seeds that failed as listed."""
    name = test_dir.name
    out = build / name
    out.mkdir(parents=True, exist_ok=True)
    log = out / "run.log"
    log.write_text("")
    for stale in out.glob("coverage*.dat"):
        stale.unlink()
    verdicts = out / "verdicts.txt"
    verdicts.write_text("")
    seeds = seeds_of(test_dir, regress)
    plusargs_file = test_dir / "plusargs"
    plusargs = plusargs_file.read_text().split() if plusargs_file.exists() else []

    bench = bench_of(test_dir)
    with LOCKS_GUARD:
        lock = BUILD_LOCKS.setdefault(bench, threading.Lock())
    with lock:
        if bench not in BUILD_RESULTS:
            BUILD_RESULTS[bench] = build_model(bench, build, extra_defines, timeout, coverage, log)
    model, build_ok = BUILD_RESULTS[bench]
    if not build_ok:
        why = "build failed" + ("" if bench == test_dir else f" (bench {bench.name})")
        return name, "FAIL", why, [], []
    if coverage:
        timeout *= COVERAGE_TIMEOUT_SCALE

    # Every seed runs even after one fails, so a listed failure cannot hide the cover points and
    # results of the seeds after it. A mutant run needs only the first failure.
    failures, listed_failures, passed_checks, known_seeds = [], [], [], []
    for seed in seeds:
        listed = known.get((name, seed), {})
        why, failed_checks = run_seed_verdict(test_dir, out, log, model, seed, plusargs, coverage,
                                              timeout)
        if failed_checks is not None:
            passed_checks += [f"{name}/{seed}/{check}"
                              for check in sorted(set(listed) - failed_checks)]
        unlisted = sorted(failed_checks - set(listed)) if failed_checks else []
        if why and failed_checks and not unlisted:
            verdict = "KNOWN"
            known_seeds.append(seed)
            listed_failures.append(f"seed {seed} {','.join(sorted(failed_checks))} as listed")
        elif why:
            verdict = "FAIL"
            failures.append(f"{why}, seed {seed}" + (f": {','.join(unlisted)} not listed"
                                                      if unlisted else ""))
        else:
            verdict = "PASS"
        with open(verdicts, "a") as record:
            record.write(f"{seed} {verdict}\n")
        if verdict == "FAIL" and first_failure:
            break
    if failures:
        return name, "FAIL", "; ".join(failures + listed_failures), passed_checks, known_seeds
    if listed_failures:
        return name, "KNOWN", "; ".join(listed_failures), passed_checks, known_seeds
    return name, "PASS", "", passed_checks, known_seeds


def read_check(text, rc):
    """The checks a check script names as failed, or None when its output cannot be read as a
    verdict: no count line, a count that differs from the failure lines, or failure lines with a
    zero exit status."""
    names = CHECK_FAIL.findall(text)
    ends = CHECK_END.findall(text)
    if not ends:
        return None if rc != 0 or names else set()
    if len(ends) != 1 or int(ends[0]) != len(names) or (rc == 0) != (not names):
        return None
    return set(names)


def run_seed(test_dir, out, log, model, seed, plusargs, coverage, timeout):
    """Generate, simulate and check one seed; the reason it failed, or an empty string."""
    why, _ = run_seed_verdict(test_dir, out, log, model, seed, plusargs, coverage, timeout)
    return f"{why}, seed {seed}" if why else ""


def run_seed_verdict(test_dir, out, log, model, seed, plusargs, coverage, timeout):
    """Generate, simulate and check one seed. Returns why it failed (empty if it passed) and the
    set of failed checks the check script named, which is None when they are unknown. Only a
    failure of named checks alone, after a clean simulation, can be a listed one."""
    if (test_dir / "gen.py").exists():
        rc = run([sys.executable, str(test_dir / "gen.py"), str(out), seed], out, log, timeout)
        if rc != 0:
            return f"gen.py exit {rc}", None
    sim_log = out / f"sim_{seed}.log"
    sim_log.write_text("")
    sim = [str(model), f"+seed={seed}", "+verilator+rand+reset+2",
           f"+verilator+seed+{seed}", *plusargs]
    if coverage:
        sim.append(f"+verilator+coverage+file+coverage_{seed}.dat")
    rc = run(sim, out, sim_log, timeout)
    text = sim_log.read_text()
    with open(log, "a") as f:
        f.write(text)
    if rc != 0:
        return f"simulation exit {rc}", None
    if "TEST FAILED" in text or "%Error" in text or "TEST PASSED" not in text:
        return "no pass line or a failure reported", None
    if not (test_dir / "check.py").exists():
        return "", set()
    check_log = out / f"check_{seed}.log"
    check_log.write_text("")
    check = [sys.executable, str(test_dir / "check.py"), str(out), seed]
    rc = run(check, out, check_log, timeout)
    text = check_log.read_text()
    with open(log, "a") as f:
        f.write(text)
    failed = read_check(text, rc)
    if failed is None:
        return f"check.py exit {rc} without a verdict that names every failed check", None
    if rc != 0:
        return f"check.py exit {rc}", failed
    return "", failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("select", nargs="*", help="regular expressions on test names")
    parser.add_argument("-j", "--jobs", type=int, default=int(os.environ.get("TEST_JOBS", "4")))
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("-D", "--define", action="append", default=[])
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage, one coverage_<seed>.dat per simulation")
    parser.add_argument("--build-dir", type=pathlib.Path, default=BUILD,
                        help="folder that holds one build folder per test")
    parser.add_argument("--first-failure", action="store_true",
                        help="stop a test's seeds at its first failing seed")
    parser.add_argument("--regress", action="store_true",
                        help="also the tests of dv/regress_only.txt and every test's regress_seeds")
    args = parser.parse_args()

    every = {t.name for t in find_tests([], regress=True)}
    regress_only = read_regress_only()
    stale = sorted(set(regress_only) - every)
    if stale:
        print(f"dv/regress_only.txt names no test folder: {' '.join(stale)}")
        print("0 passed, 1 failed")
        return 1
    known_checks, known_tests, problems = read_known_checks(every, regress_only)
    if problems:
        for problem in problems:
            print(f"dv/known_issues.txt: {problem}")
        print("0 passed, 1 failed")
        return 1
    tests = schedule(find_tests(args.select, args.regress))
    defines = [f"+define+{d}" for d in args.define]
    if not tests:
        print("no tests found")
        print("0 passed, 1 failed")
        return 1

    start = time.time()
    results = []
    cost = args.build_dir.resolve() / "cpu_seconds.tsv"
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_test_verdict, t, defines, args.timeout, args.coverage,
                               args.build_dir.resolve(), args.regress, args.first_failure,
                               known_checks)
                   for t in tests]
        for fut in concurrent.futures.as_completed(futures):
            name, tag, why, passed_checks, known_seeds = fut.result()
            if tag == "FAIL" and name in known_tests:
                tag = "KNOWN"
            if tag == "PASS" and name in known_tests:
                passed_checks.append(name)
            print(f"{tag:5} {name} {why}".rstrip(), flush=True)
            results.append((name, tag, passed_checks, known_seeds))
            write_cpu_seconds(cost)

    # A listed check that passes fails the run until its line is removed, because the line would
    # otherwise let that check fail again unnoticed.
    passed = sum(1 for _, tag, _, _ in results if tag == "PASS")
    known_failed = [name for name, tag, _, _ in results if tag == "KNOWN"]
    failed = [name for name, tag, _, _ in results if tag == "FAIL"]
    stale = [key for _, _, keys, _ in results for key in keys]
    for name, tag, _, seeds in results:
        if tag == "KNOWN" and name in known_tests:
            print(f"known issue, still failing: {name}: {known_tests[name]}")
        for seed in seeds:
            for reason in dict.fromkeys(known_checks[(name, seed)].values()):
                print(f"known issue, still failing: {name}/{seed}: {reason}")
    for key in stale:
        print(f"FAIL  listed in dv/known_issues.txt but passed: {key}")
    print(f"elapsed {time.time() - start:.0f} s")
    write_cpu_seconds(cost)
    print(f"processor time {sum(CPU_SECONDS.values()) / 60:.1f} core-minutes, by test in {cost}")
    print(f"{len(known_failed)} tests failed only in checks listed in dv/known_issues.txt")
    print(f"{passed} passed, {len(failed) + len(stale)} failed")
    return 1 if failed or stale else 0


if __name__ == "__main__":
    sys.exit(main())
