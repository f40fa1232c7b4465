import topscene

PACKETS = 2
NBLK = 2
SNR_DB = 15.0
PATHS = 4
SCALE = 0.002
LEAD_FB = 160
GAP_FB = 160
TAIL_FB = 400


def test_mode():
    """The e2e_sv mode with distinct pseudo-noise references."""
    return topscene.use_pn(topscene.sv_mode(nblk=NBLK))


def next_start(mode, rng):
    """Transmit offset of packet 1 from packet 0, inside the middle half of packet 0's
    postamble window, so the scale and the path spread keep it inside."""
    half = topscene.window_half(mode)
    start = mode.l_nom + int(rng.integers(-half // 2, half // 2 + 1))
    # Packet 0's last block, with every path, must be over before packet 1's preamble.
    block_end = mode.d0 + mode.nblk * mode.block_fb - mode.osr * mode.lpc
    assert block_end < start, (block_end, start)
    return start
