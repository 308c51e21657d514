#!/usr/bin/env python3
"""Merges the coverage of the make test runs and checks it against the limits."""
import os, re, subprocess, sys

BUILD = os.environ.get("BUILD", "build")
LIMIT = 90.0
BRANCHES = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
errors = []

# RUNS OF EVERY VARIANT
# A bench named for one variant counts for that variant only, any other for both
runs = {"lr": [], "sr": []}
for line in open("dv/tests.list"):
    if line.strip() and not line.lstrip().startswith("#"):
        name, binary = line.split()[1:3]
        path = f"{BUILD}/coverage/{name}.dat"
        if not os.path.isfile(path):
            errors.append(f"no coverage file {path}")
            continue
        bench = binary.split("/")[0]
        for variant in runs:
            other = "sr" if variant == "lr" else "lr"
            if not re.search(rf"(^|_){other}", bench) and not (other == "lr" and bench.startswith("mlse")):
                runs[variant].append(path)

# EXCLUSIONS: path[:first[-last]] and the reason
exclusions = []
for number, line in enumerate(open("dv/coverage_exclusions.txt"), 1):
    match = re.match(r"^([^\s:#]+)(?::(\d+)(?:-(\d+))?)?\s+\S", line)
    if match:
        first = int(match[2] or 0)
        exclusions.append((match[1], first, int(match[3] or match[2] or 1e9)))
    elif line.strip() and not line.startswith("#"):
        errors.append(f"dv/coverage_exclusions.txt:{number}: no path or no reason")


def excluded(file, line):
    return any(file == path and first <= line <= last for path, first, last in exclusions)


# Counts by source point, summed over instances: {(file, line, column, comment, type): count}
def merge(variant, paths):
    merged = f"{BUILD}/coverage.{variant}.dat"
    if not paths or subprocess.run(["verilator_coverage", "--write", merged] + paths).returncode != 0:
        errors.append(f"verilator_coverage could not merge the {variant} runs")
        return {}
    points = {}
    for line in open(merged):
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            if not line.startswith("# SystemC::Coverage"):
                errors.append(f"{merged}: unparsed line {line.strip()[:80]}")
            continue
        keys = dict(field.split("\x02", 1) for field in match[1].split("\x01") if field)
        # Source lines of the point, none for an else without statements
        lines = keys.get("S", keys["l"] if keys["t"] == "line" else "")
        spans = [range(int(a), int(b or a) + 1) for a, b in re.findall(r"(\d+)(?:-(\d+))?", lines)]
        point = (keys["f"], int(keys["l"]), keys.get("n"), keys.get("o"), keys["t"])
        entry = points.setdefault(point, [0, {n for span in spans for n in span}])
        entry[0] += int(match[2])
    return points


# LINES AND BRANCHES OF THE SHIPPED RTL
user = {}
for variant, paths in runs.items():
    shipped = {f.strip() for f in open(f"rtl/stg_pam4rx_{variant}.f") if f.startswith("rtl/") and not f.startswith("rtl/sva/")}
    files = {}
    for (file, line, column, comment, kind), (count, lines) in merge(variant, paths).items():
        if kind == "user":
            user[(file, line, column, comment)] = user.get((file, line, column, comment), 0) + count
        if kind not in ("line", "branch") or file not in shipped or excluded(file, line):
            continue
        tally = files.setdefault(file, [{}, {}])
        for number in lines:
            tally[0][number] = tally[0].get(number, False) or count > 0
        if kind == "branch" or comment in BRANCHES:
            tally[1][(line, column, comment)] = count > 0

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{variant.upper()} variant, {len(paths)} runs: lines and branches hit of the shipped RTL")
    totals = [0, 0, 0, 0]
    for file, (lines, branches) in sorted(files.items()):
        row = [sum(lines.values()), len(lines), sum(branches.values()), len(branches)]
        totals = [a + b for a, b in zip(totals, row)]
        print(f"  {file:40s} lines {row[0]:5d}/{row[1]:<5d} {percent(*row[:2]):5.1f}%  branches {row[2]:5d}/{row[3]:<5d} {percent(*row[2:]):5.1f}%")
    print(f"  {'total':40s} lines {totals[0]:5d}/{totals[1]:<5d} {percent(*totals[:2]):5.1f}%  branches {totals[2]:5d}/{totals[3]:<5d} {percent(*totals[2:]):5.1f}%")
    # Every shipped module has points, unless all of it is excluded; packages and interfaces need none
    missing = shipped - set(files) - {f for f, first, last in exclusions if first == 0}
    errors += [f"{variant}: no coverage points in {file}" for file in sorted(missing) if re.search(r"^module\b", open(file).read(), re.M)]
    for label, hit, total in (("lines", *totals[:2]), ("branches", *totals[2:])):
        if percent(hit, total) < LIMIT:
            errors.append(f"{variant}: {percent(hit, total):.1f}% of {label}, under {LIMIT:.0f}%")

# COVER POINTS
# A point of dv/coverage_gaps.list that no run hits is reported and does not fail, as a known
# failure does not fail make test. A listed point that is hit, or that does not exist, fails.
gaps = {}
for number, line in enumerate(open("dv/coverage_gaps.list"), 1):
    if line.strip() and not line.startswith("#"):
        fields = line.split(None, 1)
        if len(fields) < 2:
            errors.append(f"dv/coverage_gaps.list:{number}: no reason")
        gaps[fields[0]] = False
never = sorted(point for point, count in user.items() if count == 0 and not excluded(point[0], point[1]))
names = {comment for file, line, column, comment in user}
print(f"cover points: {len(user) - len(never)} of {len(user)} hit")
for file, line, column, comment in never:
    if comment in gaps:
        gaps[comment] = True
        print(f"coverage: known gap, never hit: {file}:{line} {comment}")
    else:
        errors.append(f"cover point never hit: {file}:{line} {comment}")
errors += [f"dv/coverage_gaps.list: {name} is hit" for name, missed in gaps.items() if name in names and not missed]
errors += [f"dv/coverage_gaps.list: no cover point {name}" for name in gaps if name not in names]

for error in errors:
    print("coverage:", error)
sys.exit(1 if errors else 0)
