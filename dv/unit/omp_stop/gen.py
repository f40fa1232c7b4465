import json
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "omp_common"))
import ompcase  # noqa: E402

# Inputs that eu_omp read in two top-level runs, recorded with dv/model/omptrace.py: packet 0 of
# mode_change and seed 3 of cp_modes (64-QAM at 22 dB).
CASES = {"1": "mode_change.json", "2": "cp_64qam.json"}

CASE_DIR = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases" / "omp_stop"
case = json.loads((CASE_DIR / CASES[sys.argv[2]]).read_text())
ompcase.write_replay(sys.argv[1], case)
