import topscene

PACKETS = 2
NBLK = 2
SNR_DB = 15.0
PATHS = 4
SCALE = 0.002
LEAD_FB = 400              # packet 0's preamble span would start about 150 frames below frame 0
GAP_FB = 700               # keeps packet 0's postamble out of packet 1's preamble span
TAIL_FB = 1000             # covers packet 1's postamble span and claim margin
REFINE_WIN = 512
# Silence between each reference and the blocks, wider than the window plus half the prototype.
# With block samples inside the spans the amplitude alignment of the model's pass took the blocks
# of both ends for the path at W_r 512 and returned a scale near -0.35.
MODE_GAP = 608
# Frames between zero and either packet's preamble span start in the planned layout, so that the
# device's capture offset and the detector's timing cannot move a span across frame 0.
CLAIM_CLEARANCE = 64
WAIT_CYCLES = 2_000_000    # after the last stimulus frame, room for packet 1's pass and blocks


def test_mode():
    """The e2e_sv mode with the pass at W_r 512 and long gaps around the blocks."""
    mode = topscene.sv_mode(nblk=NBLK, refine_enable=True, refine_win=REFINE_WIN, gap=MODE_GAP)
    assert not mode.rule_violations(), mode.rule_violations()
    return mode


def planned_t_pre(mode, packet, scale):
    """Detector preamble time of a packet in the planned stream, sweep bias included."""
    start = LEAD_FB + packet * (mode.packet_fb + GAP_FB)
    return start * (1 + scale) + mode.sweep_delay * scale
