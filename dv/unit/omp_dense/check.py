import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "omp_common"))
import ompcase  # noqa: E402

failures = ompcase.check_case(sys.argv[1])
print(f"CHECK END {failures} failed")
sys.exit(1 if failures else 0)
