import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "omp_common"))
import ompcase  # noqa: E402

# OMP share of the N 256, Dp 2, S 32 row of the architecture budget, eight
# channels: IFFTs 0.14 M, MAC lanes 0.14 M and other work 0.03 M cycles.
# The block took 305,505 cycles once the QR RAM became one-port, 1,165 more
# than before, the held writebacks delaying the reads behind them. The
# register slices on AR, AW, W and the CIR output add a cycle to every read
# burst, write burst and CIR entry, and the block then took 305,494 cycles.
BUDGET = 310_000

failures = ompcase.check_case(sys.argv[1])
_, _, _, cycles = ompcase.read_outputs(sys.argv[1])
measured = cycles[0][1]
print(f"block cycles {measured}, budget {BUDGET}, {measured / BUDGET:.2f} of it")
if measured > BUDGET:
    print("FAIL block cycles over the budget")
    failures += 1
sys.exit(1 if failures else 0)
