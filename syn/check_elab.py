#!/usr/bin/env python3
"""Fail unless the Yosys check found no problem in the elaborated design."""
import pathlib
import re
import sys

log = pathlib.Path(sys.argv[1])
report = log.parent / "check.txt"
if not report.exists():
    print(f"missing {report}")
    sys.exit(1)
text = report.read_text()
match = re.search(r"Found and reported (\d+) problems", text)
if not match:
    print("no problem count in the Yosys check report")
    sys.exit(1)
problems = int(match.group(1))
for line in text.splitlines():
    if line.startswith("Warning"):
        print(line)
print(f"yosys check: {problems} problems")
sys.exit(0 if problems == 0 else 1)
