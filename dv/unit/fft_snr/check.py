import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "fft_common"))
import fftcase  # noqa: E402

sys.exit(fftcase.check(sys.argv[1]))
