import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "comb_common"))
import combmodel  # noqa: E402
from gen import jobs  # noqa: E402

if __name__ == "__main__":
    combmodel.main_check(jobs)
