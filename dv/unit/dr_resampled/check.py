#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "dr_common"))
import dr_case  # noqa: E402

# The design's spans differ from the model's by the resampler's rounding (about 1 LSB), which
# moves the profiles by up to 1e-3 of their peak and the fine offsets by up to 2/256 sample. The
# correlation by transforms adds its own rounding bound, dr_case.TRANSFORM_BOUND, to the
# profiles and to the tie tolerance of the lag choices.
bound = 1e-3 + dr_case.TRANSFORM_BOUND
sys.exit(dr_case.check(sys.argv[1], profile_bound=bound, normalized=True, fine_bound=2,
                       tie_bound=bound))
