#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "dr_common"))
import dr_case  # noqa: E402

# Profiles and the tie tolerance of the lag choices: 2^-10 of each profile's largest entry, the
# rounding bound of the correlation by transforms (dr_case.TRANSFORM_BOUND). The fine offsets
# are the model's at the design's lags, to 1/256 sample.
sys.exit(dr_case.check(sys.argv[1], profile_bound=dr_case.TRANSFORM_BOUND, normalized=True,
                       tie_bound=dr_case.TRANSFORM_BOUND))
