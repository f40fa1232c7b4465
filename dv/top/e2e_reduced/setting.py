import topscene

PACKETS = 1
NBLK = 1
SNR_DB = 15.0
PATHS = 4
SCALE = 0.005
LEAD_FB = 160
GAP_FB = 160
TAIL_FB = 400


def test_mode():
    """The e2e_sv mode with one block and 32 taps per phase, within the reduced configuration."""
    return topscene.sv_mode(nblk=NBLK, rs_taps=32)
