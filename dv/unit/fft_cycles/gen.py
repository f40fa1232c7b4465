import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "fft_common"))
import fftcase  # noqa: E402

# Back-to-back runs on one client, so each period is one transform of the engine.
JOBS = ([(0, 7, 0, 1)] * 5 + [(0, 10, 1, 1)] * 4 + [(0, 13, 0, 1)] * 3)

fftcase.write_case(sys.argv[1], sys.argv[2], JOBS)
