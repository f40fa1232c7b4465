import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "omp_common"))
import ompcase  # noqa: E402

# OMP share of each budget row: its IFFT, MAC-lane and other columns, in cycles.
SHARE = {"1": 80_000, "2": 1_180_000, "3": 4_650_000, "4": 7_170_000}

failures = ompcase.check_case(sys.argv[1])
_, _, _, cycles = ompcase.read_outputs(sys.argv[1])
measured = cycles[0][1]
share = SHARE[sys.argv[2]]
print(f"block cycles {measured}, share {share}, {measured / share:.2f} of it")
if measured > share:
    print(f"CHECK FAIL cycles: block cycles {measured} over the share {share}")
    failures += 1
print(f"CHECK END {failures} failed")
sys.exit(1 if failures else 0)
