#!/usr/bin/env python3
"""Replace one line of a copied RTL file by its mutant text, if the line is still there.

Usage: apply.py COPY LOCATION OLD NEW, where LOCATION is the row's path:line in the
repository and COPY the file to edit. A line that later edits have moved is followed
from the commit that added the row to the table, through the diff from that version of
the file to the copy. When the history is not at hand, a line whose text stands exactly
once in the file is taken. Otherwise the line counts as gone.
"""
import pathlib
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
HUNK = re.compile(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@")


def git(*args):
    result = subprocess.run(["git", *args], capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def drawn_version(source, number, old):
    """Text of the file as it stood when the row was drawn, or None."""
    commits = git("log", "--reverse", "--format=%H", "-S", f"\t{source}:{number}\t", "--", TABLE)
    for commit in (commits or "").split():
        text = git("show", f"{commit}:{source}")
        if text is None:
            continue
        lines = text.splitlines()
        if number <= len(lines) and lines[number - 1].strip() == old:
            return text
    return None


def follow(drawn, copy, number):
    """Line of the copy that line number of the drawn text became, or None if it was edited."""
    before = pathlib.Path(copy).with_suffix(".drawn")
    before.write_text(drawn)
    diff = subprocess.run(
        ["git", "diff", "--no-index", "--no-color", "--histogram", "-U0", str(before), copy],
        capture_output=True,
        text=True,
    ).stdout
    before.unlink()
    shift = 0
    for line in diff.splitlines():
        match = HUNK.match(line)
        if not match:
            continue
        old_start, old_count, _, new_count = (int(group) if group else 1 for group in match.groups())
        if old_count == 0:
            old_start += 1
        if number < old_start:
            break
        if number < old_start + old_count:
            return None
        shift += new_count - old_count
    return number + shift


def main():
    copy, location, old, new = sys.argv[1:5]
    source, number = location.rsplit(":", 1)
    number = int(number)
    if not pathlib.Path(copy).is_file():
        sys.exit(1)
    lines = pathlib.Path(copy).read_text().splitlines(keepends=True)

    if number > len(lines) or lines[number - 1].strip() != old:
        drawn = drawn_version(source, number, old)
        if drawn is not None:
            number = follow(drawn, copy, number)
        else:
            matches = [index + 1 for index, line in enumerate(lines) if line.strip() == old]
            number = matches[0] if len(matches) == 1 else None
        if number is None or lines[number - 1].strip() != old:
            sys.exit(1)

    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + new + "\n"
    pathlib.Path(copy).write_text("".join(lines))


if __name__ == "__main__":
    main()
