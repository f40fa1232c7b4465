import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "det_common"))
import det_cases  # noqa: E402

det_cases.throughput_case(sys.argv[1], int(sys.argv[2]))
