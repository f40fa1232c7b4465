import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "comb_common"))
import combmodel  # noqa: E402
from gen import jobs  # noqa: E402

# Cycles from command to done may exceed one cycle per active channel-bin (one per other bin)
# by this factor, plus the first 64 bins of every channel (32 beats) and a fixed allowance for
# the info read, the weights and the pipeline drain.
RATE_FACTOR = 1.1
FIRST_CHUNK_CYCLES = 32
FIXED_CYCLES = 200


def rate(chk, model_jobs, done):
    print("job  channels  bins  data bins  channel-bins  cycles  per channel-bin")
    for job_index, blk, channels, cycles in done:
        job = model_jobs[job_index]
        data = int(np.sum((job["map"] & 3) == 2))
        work = data * max(channels, 1) + (job["n"] - data)
        print("%3d  %8d  %4d  %9d  %12d  %6d  %15.3f" % (job_index, channels, job["n"], data, work,
                                                         cycles, cycles / work))
        if cycles > RATE_FACTOR * work + FIRST_CHUNK_CYCLES * channels + FIXED_CYCLES:
            chk.fail("job %d block %d: %d cycles for %d channel-bins" % (job_index, blk, cycles, work))


if __name__ == "__main__":
    combmodel.main_check(jobs, rate)
