import pathlib
import runpy

# The first mode of omp_behav, which ends in about 40 k cycles, under a watchdog of 1 M cycles,
# so a context that stalls fails in seconds rather than after the bench's default 20 M cycles.
runpy.run_path(str(pathlib.Path(__file__).resolve().parent.parent / "omp_behav" / "gen.py"),
               run_name="__main__")
