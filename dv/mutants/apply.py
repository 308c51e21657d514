#!/usr/bin/env python3
"""Replace one line of a copied RTL file by its mutant text, if the line is still there."""
import pathlib
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = pathlib.Path(path).read_text().splitlines(keepends=True)
if number > len(lines) or lines[number - 1].strip() != old:
    sys.exit(1)
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new + "\n"
pathlib.Path(path).write_text("".join(lines))
