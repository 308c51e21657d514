#!/usr/bin/env python3
"""Replace one line of a copied RTL file by its mutant text, if the line is still there.

A line that edits above it have moved is found by its text when exactly one line of the
file carries it; otherwise the line counts as gone.
"""
import pathlib
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = pathlib.Path(path).read_text().splitlines(keepends=True)
if number > len(lines) or lines[number - 1].strip() != old:
    matches = [index for index, line in enumerate(lines) if line.strip() == old]
    if len(matches) != 1:
        sys.exit(1)
    number = matches[0] + 1
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new + "\n"
pathlib.Path(path).write_text("".join(lines))
