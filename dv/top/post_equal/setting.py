import topscene

PACKETS = 2
NBLK = 2
SNR_DB = 15.0
PATHS = 4
SCALE = 0.002
LEAD_FB = 160
GAP_FB = 160
# The postamble of packet 1 opens a packet of its own, whose window must close inside the stream.
TAIL_FB = 1700


def test_mode():
    """The e2e_sv mode, whose preamble and postamble are one chirp."""
    mode = topscene.sv_mode(nblk=NBLK)
    assert (mode.tables["pre"] == mode.tables["post"]).all()
    return mode


def next_start(mode, rng):
    """Packet 1 starts where packet 0's postamble would have, so packet 0 still has an interval
    of the plant's scale if packet 1's preamble closes it."""
    return mode.l_nom
