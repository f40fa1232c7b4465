import numpy as np

import mode as modes
import plant

SNR_DB = 15.0
SCALE = 0.002
# The preamble span starts W_r (1 + a) samples, with a the coarse scale of 10%, plus the sweep
# correction and half the prototype ahead of the preamble, and must start after capture does.
LEAD_FB = 800
GAP_FB = 160
# The claim end of the postamble span lies about 890 fb samples past the coarse postamble at
# the coarse scale of 10%, and the job starts only once the ring writer has passed it.
TAIL_FB = 1200
WAIT_CYCLES = 3_000_000    # the job ends well after the stream
SURFACE_B = 192            # surface path delay in samples at rate B
DIRECT_GAIN = 0.7          # below the surface path's 1.0, so that path wins the alignment
LLR_GAIN = 13 / 256


def test_mode():
    """B 96 kHz (R 1, OSR 2), N 1,024, Lg 256, one block, hyperbolic references and the pass.

    The blocks are timed on the surface path, so Lpc takes the direct path 192 samples ahead,
    and the gap keeps the surface echo of the preamble out of block 0's window. The postamble
    window reaches the surface path's postamble, which the detector takes once the direct one
    is gone."""
    mode = modes.Mode(fc_hz=60e3, cic_ratio=1, osr=2, n=1024, lg=256, lpc=200, nblk=1,
                      pilot_dp=2, omp_o=1, s_max=8, modulation="qpsk", pre_len=256, post_len=256,
                      gap=448, post_margin=448, refine_enable=True)
    mode.refine_win = mode.osr * mode.lg + modes.REFINE_COARSE_ERROR
    modes.build_tables(mode)
    modes.use_hfm(mode)
    mode.llr_gain = LLR_GAIN
    assert not mode.rule_violations(), mode.rule_violations()
    assert mode.d0 - mode.osr * mode.lpc >= mode.pre_len
    return mode


def surface_fb(mode):
    return SURFACE_B * mode.osr


def channel(mode, rng):
    scale = SCALE + rng.uniform(-2e-4, 2e-4)
    phases = rng.uniform(0, 2 * np.pi, 2)
    paths = [plant.Path(delay=0.0, gain=DIRECT_GAIN * np.exp(1j * phases[0]), scale=scale),
             plant.Path(delay=surface_fb(mode) / mode.fb, gain=np.exp(1j * phases[1]), scale=scale)]
    return plant.Plant(paths=paths, snr_db=np.full(8, SNR_DB))


def fade(mode, scale):
    """Receive times in seconds over which the direct path fades from full to nothing: from the
    end of its block to just before its postamble."""
    block_end = mode.d0 + mode.nblk * mode.block_fb - mode.osr * mode.lg
    start = (LEAD_FB + block_end + 32) * (1 + scale) / mode.fb
    stop = (LEAD_FB + mode.l_nom - 32) * (1 + scale) / mode.fb
    return start, stop
