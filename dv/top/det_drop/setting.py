import topscene

PACKETS = 4
JOBS = 3
POSTED = 4
DESC_COUNT = 8
SNR_DB = 15.0
PATHS = 4
SCALE = 0.002
LEAD_FB = 160
GAP_FB = 300
TAIL_FB = 300
# A long gap on both sides of the block and a postamble window wider than the packet let two
# packets stay open while a third preamble arrives.
BLOCK_GAP = 300
POST_MARGIN = 1200
# transmit offsets of packets 1 and 2 from the packet before, in fb samples
SECOND_AFTER = 1064
THIRD_AFTER = 1306


def test_mode():
    """The e2e_sv mode at R 1 (fb 192 kS/s, fc 60 kHz) with one block, distinct pseudo-noise
    references and the wide window. R 1 halves the bit clocks of the long scene."""
    return topscene.use_pn(topscene.sv_mode(nblk=1, gap=BLOCK_GAP, post_margin=POST_MARGIN,
                                            cic_ratio=1, fc_hz=60e3))


def windows(mode, position):
    """Postamble window of a packet whose preamble lies at position."""
    half = mode.l_nom * 10486 // 2 ** 20 + 1 + mode.post_margin
    return position + mode.l_nom - half, position + mode.l_nom + half
