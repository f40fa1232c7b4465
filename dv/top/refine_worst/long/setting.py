import mode as modes

SCALE = 0.01
SNR_DB = 20.0
PATHS = 5
LEAD_FB = 1200         # the preamble span reads W_r + rs_taps / 2 samples ahead of the preamble
GAP_FB = 96
TAIL_FB = 1300         # covers the postamble span of W_r and the claim margin
REF_LEN = 4096         # longest reference
REFINE_WIN = 1024      # RefineWinMax
RING_LOG2 = 17


def test_mode():
    """The largest cost of the refinement pass on the shortest packet: fb 192 kS/s (B 96 kHz at
    OSR 2), hyperbolic references of 4,096 at both ends, W_r 1,024, and one block of the
    smallest N with the smallest guard. Without band-edge nulls the comb holds 64 pilots, so
    S_max is 16. The bench runs the real bit clock, because the detector needs 1,024 cycles per
    sample with these references and a faster clock overflows its input FIFO."""
    mode = modes.Mode(fc_hz=60e3, cic_ratio=1, osr=2, n=128, lg=16, lpc=4, nblk=1, edge_nulls=0,
                      pilot_dp=2, omp_o=2, modulation="qpsk", pre_len=REF_LEN, post_len=REF_LEN,
                      refine_enable=True, refine_win=REFINE_WIN, ring_log2=RING_LOG2)
    mode.s_max = min(32, mode.pilot_count // 4)
    modes.build_tables(mode)
    modes.use_hfm(mode)

    # The narrowest gaps of the packet format: the sweep peak moves by up to 0.01 sweep_delay.
    mode.gap = int(0.01 * abs(mode.sweep_delay) + mode.det_hold / 4) + 1
    assert not mode.rule_violations(), mode.rule_violations()
    return mode
