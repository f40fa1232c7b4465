import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "omp_common"))
import ompcase  # noqa: E402

sys.exit(1 if ompcase.check_case(sys.argv[1]) else 0)
