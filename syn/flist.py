#!/usr/bin/env python3
"""Print the source files of a -F file list, one per line, for the flow."""
import pathlib
import sys


def expand(path):
    base = path.parent
    files = []
    for line in path.read_text().split("\n"):
        line = line.split("//")[0].strip()
        if not line or line.startswith("+"):
            continue
        if line.startswith("-F"):
            files += expand((base / line[2:].strip()).resolve())
        else:
            files.append(str((base / line).resolve()))
    return files


print(" ".join(expand(pathlib.Path(sys.argv[1]).resolve())))
