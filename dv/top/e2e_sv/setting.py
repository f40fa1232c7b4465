import mode as modes
import receiver

PACKETS = 2
NBLK = 2
SNR_DB = 15.0
PATHS = 4
LEAD_FB = 160
GAP_FB = 160
TAIL_FB = 400
# Fixed because the gain is written with the configuration, before any sample exists. At 15 dB
# per hydrophone it puts the median data LLR near the 24 LSB that choose_llr_gain aims for.
LLR_GAIN = 13 / 256


def test_mode():
    """The e2e_qpsk mode with fewer blocks per packet."""
    mode = modes.Mode(fc_hz=60.5e3, cic_ratio=2, osr=2, n=256, lg=32, lpc=8, nblk=NBLK,
                      pilot_dp=4, omp_o=2, modulation="qpsk", pre_len=128, post_len=128)
    mode.s_max = mode.pilot_count // 4
    modes.build_tables(mode)
    mode.sweep_delay = receiver.sweep_delay(mode)
    mode.llr_gain = LLR_GAIN
    return mode
