#!/usr/bin/env python3
import argparse
import re
import sys

PI_STEPS = 128
EYE_THR = 12
LINE = re.compile(r"SWEEP (\w+) (\w+) code +(\d+) pd +(-?[\d.]+)((?: \| T\d+ +[\d.]+ +\d+ +[\d.]+)+)")
COLUMN = re.compile(r"T(\d+) +([\d.]+) +(\d+) +([\d.]+)")


def read_sweeps(path):
    # One curve per variant and tap set: mean pd_sum, mean and largest c at EYE_THR per code
    curves = {}
    with open(path) as log:
        for line in log:
            match = LINE.search(line)
            if not match:
                continue
            variant, label, code, pd, columns = match.groups()
            closed = {int(t): (float(mean), int(largest)) for t, mean, largest, _ in COLUMN.findall(columns)}
            if EYE_THR not in closed:
                sys.exit(f"{path}: no eye_thr {EYE_THR} column in '{line.strip()}'")
            curve = curves.setdefault(f"{variant} {label}", {})
            curve[int(code)] = (float(pd), *closed[EYE_THR])
    for name, curve in curves.items():
        if sorted(curve) != list(range(PI_STEPS)):
            sys.exit(f"{path}: the {name} sweep has {len(curve)} of {PI_STEPS} codes")
    return curves


def zeros(curve):
    # The detector is negative when sampling late, so a zero that pd_sum crosses downwards as the
    # code rises pulls the phase onto it (stable) and one crossed upwards pushes it off. Each zero
    # is placed by linear interpolation and read at its nearest code.
    stable = []
    unstable = []
    for code in range(PI_STEPS):
        here = curve[code][0]
        ahead = curve[(code + 1) % PI_STEPS][0]
        if here > 0.0 >= ahead:
            found = stable
        elif here < 0.0 <= ahead:
            found = unstable
        else:
            continue
        position = (code + here / (here - ahead)) % PI_STEPS
        found.append((position, round(position) % PI_STEPS))
    return stable, unstable


def open_codes(curve):
    codes = [code for code in range(PI_STEPS) if curve[code][2] == 0]
    ranges = []
    for code in codes:
        if ranges and ranges[-1][1] == code - 1:
            ranges[-1][1] = code
        else:
            ranges.append([code, code])
    return ", ".join(f"{low}" if low == high else f"{low} to {high}" for low, high in ranges) or "none"


def main():
    parser = argparse.ArgumentParser(description="Zeros of the S-curve and open codes of a sweep log.")
    parser.add_argument("logs", nargs="+", help="logs of the clock-recovery testbench in sweep mode")
    args = parser.parse_args()
    for path in args.logs:
        for name, curve in read_sweeps(path).items():
            stable, unstable = zeros(curve)
            stable_text = ", ".join(f"{position:.1f} ({curve[nearest][1]:.1f})" for position, nearest in stable)
            unstable_text = ", ".join(f"{position:.1f}" for position, _ in unstable)
            print(f"{path}: {name}: stable zeros (mean c at eye_thr {EYE_THR}) {stable_text or 'none'}; "
                  f"unstable zeros {unstable_text or 'none'}; codes where no block has c > 0: "
                  f"{open_codes(curve)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
