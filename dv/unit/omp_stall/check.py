import pathlib
import runpy

runpy.run_path(str(pathlib.Path(__file__).resolve().parent.parent / "omp_behav" / "check.py"),
               run_name="__main__")
