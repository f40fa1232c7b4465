import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "fft_common"))
import fftcase  # noqa: E402

# Both clients issue a random mix of sizes and directions at once.
rng = np.random.default_rng(1000 + int(sys.argv[2]))
JOBS = [(client, int(rng.integers(5, 11)), int(rng.integers(0, 2)), 1)
        for _ in range(6) for client in (0, 1)]

fftcase.write_case(sys.argv[1], sys.argv[2], JOBS, level_db=-6.0)
