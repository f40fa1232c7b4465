#!/usr/bin/env python3
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "dr_common"))
import dr_case  # noqa: E402

failures = dr_case.compare(sys.argv[1])
for failure in failures:
    print("FAIL:", failure)
print("CHECK PASSED" if not failures else "CHECK FAILED")
sys.exit(1 if failures else 0)
