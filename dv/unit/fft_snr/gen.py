import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "fft_common"))
import fftcase  # noqa: E402

# Full-scale forward and inverse runs, then two small inputs that the first pass normalizes.
JOBS = ([(0, log2n, inverse, 1) for log2n in (5, 7, 10) for inverse in (0, 1)]
        + [(1, 13, 0, 1), (1, 10, 0, 1, -40.0), (0, 7, 1, 1, -80.0)])

fftcase.write_case(sys.argv[1], sys.argv[2], JOBS)
