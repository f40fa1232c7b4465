#!/usr/bin/env python3
import pathlib
import sys
from fractions import Fraction

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "rs_common"))
import rs_model  # noqa: E402

builddir = sys.argv[1]
case, data, dump = rs_model.load_run(builddir)
expect = data["expect"]
labels = list(range(case.nblk))
failures = rs_model.compare(case, expect, dump, labels)
failures += rs_model.check_positions(builddir, case, labels)

# Final position against the exact ratio, in input frames.
num, den, exact = (int(v) for v in (pathlib.Path(builddir) / "ratio.txt").read_text().split())
total = case.nblk * case.count
with open(pathlib.Path(builddir) / "pos.txt") as f:
    final = dict(line.split() for line in f)[str(case.nblk - 1)]
got = Fraction(int(final, 16), rs_model.ONE)
want = Fraction(case.rs_start, rs_model.ONE) + total * case.osr * Fraction(num, den)
bound = Fraction(total, 2 * rs_model.ONE)
print(f"{total} outputs per channel, final position {float(got):.9f}, "
      f"exact {float(want):.9f}, difference {float(got - want):.3e} frames")
if exact and got != want:
    failures.append("final position differs from the exact ratio")
if abs(got - want) > bound:
    failures.append(f"final position off by more than {float(bound):.3e} frames")
sys.exit(rs_model.finish(failures))
