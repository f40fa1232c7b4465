#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "dr_common"))
import dr_case  # noqa: E402

builddir, seed = sys.argv[1], int(sys.argv[2])

# Seed 1: one chunk of lags, HFM references. Seed 2: two chunks, unequal reference lengths and
# a shorter postamble delay. Seed 3: three chunks with a last one of five lags, four hydrophones,
# random-phase references and a path that drifts by more than a sample. Seed 4: two paths 7
# samples apart that swap by 9 dB between the ends, where an alignment on powers would take the
# wrong path and the alignment on amplitudes does not. Seed 5: both paths in the top 20 lags of
# the window, so the alignment scores are decided by the last products of the scan. Seeds 6
# and 7: the postamble path 50 lags later and 45 lags earlier than the preamble path against a
# bound of OSR Lg + 32 = 48 lags, refused and kept.
cases = {
    1: dr_case.Case(seed=1, len_pre=256, len_post=256, win=24),
    2: dr_case.Case(seed=2, len_pre=192, len_post=320, win=100, delay=-3.4, drift=0.55,
                    pre_bank=1, post_bank=0),
    3: dr_case.Case(seed=3, len_pre=300, len_post=200, win=130, chan_mask=0x5A, hfm=False,
                    delay=17.8, drift=-2.3, ready_pct=25, gap_pct=50, ratio=(1 << 32) - 38654705),
    4: dr_case.Case(seed=42, len_pre=256, len_post=256, win=40, path_gap=7.0,
                    post_gains=(0.45, 1.3), snr_db=-3, delay=2.2, drift=-1.4),
    5: dr_case.Case(seed=5, len_pre=128, len_post=128, win=24, delay=14.2, drift=0.6),
    6: dr_case.Case(seed=6, len_pre=128, len_post=128, win=60, delay=1.3, drift=50.0, lg=8),
    7: dr_case.Case(seed=7, len_pre=128, len_post=128, win=60, delay=3.1, drift=-45.0, lg=8),
}
dr_case.write_case(builddir, cases[seed])
