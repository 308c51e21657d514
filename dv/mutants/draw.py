#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Candidate lines of a unit are those where one operator of the fixed list applies;
loop headers and declarations are left out.
Lines are drawn with shuf from a seeded random source, control and datapath lines
separately, and the new rows are appended to the table. Rows already in the table
are never redrawn, so later draws only add rows.
"""
import argparse
import pathlib
import re
import subprocess

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (">>>", ">>"),
    ("~", ""),
    ("!", ""),
]

CONTROL = re.compile(
    r"valid|tag|req|ack|state|flag|count|rst|lock|busy|pending|flip|epoch|drain|armed|"
    r"ready|abort|grant|done|window|carry|slip|if \(|case"
)
SKIP = re.compile(r"^\s*(//|import|module|endmodule|parameter|localparam|input|output|assert|for |`)")


def mutate(text):
    for old, new in OPERATORS:
        if old == " <= " or old not in text:
            continue
        # A nonblocking assignment is not a comparison
        if old == " < " and "<=" in text:
            continue
        return old, new
    return None


def candidates(files, klass):
    rows = []
    for path in files:
        for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
            if SKIP.match(text) or not text.strip():
                continue
            if mutate(text) is None:
                continue
            is_control = bool(CONTROL.search(text))
            if (klass == "control") == is_control:
                rows.append(f"{path}:{number}")
    return rows


def shuf(lines, count, seed):
    source = pathlib.Path("/tmp") / f"stg_mutant_seed_{seed}"
    source.write_bytes((str(seed) * 4096).encode())
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True, help="make target that runs the unit's tests")
    parser.add_argument("--control", type=int, default=0)
    parser.add_argument("--data", type=int, default=0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    if not existing:
        existing = [
            "# Deliberate test bugs: each row is applied to a copy of the tree, never to the product.",
            "id\tunit\tlocation\tclass\told\tnew\ttest",
        ]
    rows = [line for line in existing if not line.startswith(("#", "id\t"))]
    taken = {line.split("\t")[2] for line in rows}
    # Number on from the largest id, because rows leave the table and the row count repeats ids
    next_id = max((int(line.split("\t")[0].lstrip("M")) for line in rows), default=0) + 1

    for klass, count in (("control", args.control), ("data", args.data)):
        pool = [row for row in candidates(args.files, klass) if row not in taken]
        for location in shuf(pool, count, args.seed):
            path, number = location.rsplit(":", 1)
            text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
            old, new = mutate(text)
            new_text = text.replace(old, new, 1)
            existing.append(
                "\t".join(
                    [f"M{next_id:02d}", args.unit, location, klass, text.strip(), new_text.strip(), args.test]
                )
            )
            next_id += 1

    table.write_text("\n".join(existing) + "\n")


if __name__ == "__main__":
    main()
