import numpy as np

import refine
import topscene
import toptest

# One packet and no descriptor at the start. With a second packet 1,632 fb samples behind the
# first on this ring, the running job's widened claim stops the writer inside the second
# packet's claim, which marks it OVERRUN as specified, so the held job would not be clean.
PACKETS = 1
NBLK = 2
SNR_DB = 15.0
PATHS = 4
SCALE = 0.002
LEAD_FB = 400              # the claim reaches 192 frames ahead of the preamble
GAP_FB = 160
TAIL_FB = 1100
REFINE_WIN = 96            # OSR Lg + 32, the least the commit takes
RING_LOG2 = 11             # the smallest ring that holds the widened claim of one packet
FRAME_BYTES = 32
DUMP_EARLY = "ring_early.hex"
DUMP_LATE = "ring_late.hex"
POST_AFTER_WRAP = 300      # fb samples past the point where the writer reaches the claim


def test_mode():
    """The e2e_sv mode with the refinement pass and a ring of 2,048 frames."""
    mode = topscene.sv_mode(nblk=NBLK, refine_enable=True, refine_win=REFINE_WIN,
                            ring_log2=RING_LOG2)
    assert not mode.rule_violations(), mode.rule_violations()
    return mode


def claim(mode, t_pre, t_post, ratio):
    """Widened claim [start, end) of a job with the pass, in frames, by the specification's rule
    at the worst scale of the postamble window."""
    return refine.claim_start(mode, t_pre), refine.postamble_span_end(mode, t_post, ratio - 1)


def ring_dump_line(name):
    return f"{toptest.RING_BASE:010x} {FRAME_BYTES << RING_LOG2} {name}"
