import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "fft_common"))
import fftcase  # noqa: E402

# Phase 0 is cut by the reset, phase 1 must then run clean.
JOBS = [(0, 10, 0, 0), (1, 10, 1, 0), (0, 10, 0, 0),
        (1, 7, 0, 1), (0, 8, 1, 1), (1, 5, 0, 1), (0, 10, 0, 1)]

fftcase.write_case(sys.argv[1], sys.argv[2], JOBS)
