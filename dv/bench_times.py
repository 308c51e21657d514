#!/usr/bin/env python3
"""Prints the Verilation, compile and run seconds, wall and CPU, of every bench of the last build."""
import glob, os

build = os.environ.get("BUILD", "build")


def seconds(path):
    try:
        wall, user, system = open(path).read().split("\n")[-2].split()
        return float(wall), float(user) + float(system)
    except (OSError, ValueError, IndexError):
        return None


tests = {}
for line in open("dv/tests.list"):
    if line.strip() and not line.lstrip().startswith("#"):
        name, binary = line.split()[1:3]
        tests.setdefault(binary.split("/")[0], []).append(name)

print(f"{'bench':16s} {'verilate':>13s} {'compile':>13s} {'tests':>5s} {'runs':>13s}  longest run (CPU s)")
totals = [0.0] * 6
for path in sorted(glob.glob(f"{build}/times/*.verilate")):
    bench = os.path.basename(path)[: -len(".verilate")]
    verilate = seconds(path) or (0, 0)
    compile_ = seconds(f"{build}/times/{bench}.compile") or (0, 0)
    runs = {name: seconds(f"{build}/times/{name}.run") for name in tests.get(bench, [])}
    runs = {name: time for name, time in runs.items() if time}
    run = (sum(t[0] for t in runs.values()), sum(t[1] for t in runs.values()))
    longest = max(runs, key=lambda name: runs[name][1], default="-")
    row = [*verilate, *compile_, *run]
    totals = [a + b for a, b in zip(totals, row)]
    print(f"{bench:16s} {row[0]:6.0f} {row[1]:6.0f} {row[2]:6.0f} {row[3]:6.0f} {len(runs):5d} {row[4]:6.0f} {row[5]:6.0f}"
          f"  {longest} ({runs[longest][1]:.0f})" if runs else f"{bench:16s} {row[0]:6.0f} {row[1]:6.0f} {row[2]:6.0f} {row[3]:6.0f}     0")
print("CPU minutes: Verilation {:.1f}, compile {:.1f}, runs {:.1f}".format(totals[1] / 60, totals[3] / 60, totals[5] / 60))
