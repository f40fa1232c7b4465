#!/usr/bin/env python3
"""FFT SNR sweep, kept out of CI because it is slow: python3 dv/unit/fft_common/sweep.py [seeds]"""
import pathlib
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent
sys.path.insert(0, str(HERE))
import fftcase  # noqa: E402

BUILD = ROOT / "build" / "fft" / "sweep"
LEVELS_DB = (0.0, -20.0, -60.0)


def main():
    seeds = int(sys.argv[1]) if len(sys.argv) > 1 else 3
    BUILD.mkdir(parents=True, exist_ok=True)
    build = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
             "-Wno-style", "--x-initial", "unique", "--x-assign", "unique",
             "-CFLAGS", "-O1", "--build-jobs", "2", "--top-module", "tb",
             "-Mdir", str(BUILD / "obj"), "-o", "Vtb",
             "-F", str(HERE / "test.f")]
    subprocess.run(build, cwd=ROOT, check=True, stdout=subprocess.DEVNULL)

    failed = 0
    for seed in range(1, seeds + 1):
        jobs = [(log2n % 2, log2n, inverse, 1, level)
                for log2n in range(5, 14) for inverse in (0, 1) for level in LEVELS_DB]
        fftcase.write_case(BUILD, seed, jobs)
        sim = subprocess.run([str(BUILD / "obj" / "Vtb"), f"+seed={seed}",
                              "+verilator+rand+reset+2", "+watchdog_cycles=2000000"],
                             cwd=BUILD, capture_output=True, text=True)
        if sim.returncode != 0 or "TEST PASSED" not in sim.stdout:
            print(sim.stdout[-2000:])
            failed += 1
            continue
        failed += fftcase.check(BUILD)
    print("sweep passed" if failed == 0 else f"sweep failed in {failed} seeds")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
