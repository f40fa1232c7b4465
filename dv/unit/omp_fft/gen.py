import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "omp_common"))
import ompcase  # noqa: E402

# The same kind of cases as omp_behav, on the FFT engine, one without CIR output.
MODES = {
    "1": dict(n_log2=8, dp_log2=1, o_log2=1, k0=-118, P=120, lg=90, s_max=10, eta=384, chan_mask=0x3C,
              cir_enable=1),
    "2": dict(n_log2=10, dp_log2=2, o_log2=2, k0=-448, P=225, lg=255, s_max=12, eta=256,
              chan_mask=0x81, cir_enable=1),
    "3": dict(n_log2=10, dp_log2=1, o_log2=0, k0=-414, P=416, lg=180, s_max=8, eta=512,
              chan_mask=0x12, cir_enable=0),
    "4": dict(n_log2=8, dp_log2=2, o_log2=0, k0=-104, P=54, lg=63, s_max=8, eta=512, chan_mask=0xFF,
              cir_enable=1),
}

seed = sys.argv[2]
cfg = dict(MODES[seed], blocks=2)
ompcase.write_case(sys.argv[1], seed, cfg)
