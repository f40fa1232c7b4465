import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "det_common"))
import det_model as dm  # noqa: E402

sys.exit(0 if dm.check(sys.argv[1]) else 1)
