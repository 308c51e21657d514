#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

CASES_DIR = Path(__file__).resolve().parents[1] / "tests" / "cases"

SUB_BLOCK = 16
WARM_UP = 16
TRACEBACK = 16
WINDOW = WARM_UP + SUB_BLOCK + TRACEBACK
CHUNK = 4096
COEF_ONE = 64.0
FEEDBACK_ONE = 128.0


# INPUT FILES

def read_taps(path):
    taps = {}
    with open(path) as table:
        for line in table:
            if line.startswith("#") or not line.strip():
                continue
            key, *values = line.split()
            taps[key] = [float(value) for value in values]
    for key in ("taps", "main", "feedback", "levels", "weights"):
        if key not in taps:
            sys.exit(f"{path}: no {key} line")
    return taps


def read_dump(path):
    header = {}
    samples = []
    valid = []
    slices = []
    transmitted = []
    with open(path) as dump:
        for line in dump:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "B":
                valid.append(int(fields[1]))
                slices.append(int(fields[2]))
                samples.append([int(value) for value in fields[3:]])
            elif fields[0] == "T":
                transmitted.extend(int(value) for value in fields[1:])
            else:
                header[fields[0]] = [float(value) for value in fields[1:]]
    lanes = int(header["lanes"][0])
    if any(len(block) != lanes for block in samples):
        sys.exit(f"{path}: block with other than {lanes} samples")
    return header, np.array(samples, dtype=float), np.array(valid, dtype=bool), \
        np.array(slices, dtype=int), np.array(transmitted, dtype=int)


# FLOATING-POINT DATAPATH

def undo_slice_errors(header, samples, slices):
    # ADC code = gain[s] * input + offset[s]; undone exactly, the ideal trim
    if "slice_offset" not in header:
        return samples
    offset = np.array(header["slice_offset"])
    gain = np.array(header["slice_gain"])
    lanes = samples.shape[1]
    slice_index = (slices[:, None] + np.arange(lanes)[None, :]) % len(offset)
    return (samples - offset[slice_index]) / gain[slice_index]


def ffe(x, usable, weights, main):
    # y(k) = sum_j w_j x(k + M - j), without rounding or saturation
    taps = len(weights)
    count = len(x)
    y = np.zeros(count)
    good = np.ones(count, dtype=bool)
    for j, weight in enumerate(weights):
        shift = main - j
        source = np.arange(count) + shift
        inside = (source >= 0) & (source < count)
        y[inside] += weight * x[source[inside]]
        good &= inside
        good[inside] &= usable[source[inside]]
    return y, good


def mlse(y, references, cores, relative_threshold):
    # Sliding-block detector: warm-up, core and traceback overlap of 16
    # symbols each, exact real metrics |y - r(s,t)|
    decisions = np.zeros((len(cores), SUB_BLOCK), dtype=int)
    flags = np.zeros((len(cores), SUB_BLOCK), dtype=bool)
    for first in range(0, len(cores), CHUNK):
        core = cores[first:first + CHUNK]
        window = core[:, None] + np.arange(-WARM_UP, SUB_BLOCK + TRACEBACK)[None, :]
        metric = np.abs(y[window][:, :, None, None] - references[None, None, :, :])

        # forward from equal metrics before the warm-up
        forward = np.zeros((len(core), 4))
        core_forward = np.zeros((len(core), SUB_BLOCK, 4))
        for n in range(WARM_UP + SUB_BLOCK):
            forward = np.min(forward[:, :, None] + metric[:, n], axis=1)
            if n >= WARM_UP:
                core_forward[:, n - WARM_UP] = forward

        # backward from equal metrics after the traceback overlap
        backward = np.zeros((len(core), 4))
        core_backward = np.zeros((len(core), SUB_BLOCK, 4))
        for n in range(WINDOW - 1, WARM_UP - 1, -1):
            if n < WARM_UP + SUB_BLOCK:
                core_backward[:, n - WARM_UP] = backward
            backward = np.min(metric[:, n] + backward[:, None, :], axis=2)

        total = core_forward + core_backward
        ordered = np.sort(total, axis=2)
        flags[first:first + CHUNK] = ordered[:, :, 1] - ordered[:, :, 0] < relative_threshold

        # one minimum-cost path through the core, lowest index on a tie
        rows = np.arange(len(core))
        previous = np.argmin(total[:, 0], axis=1)
        decisions[first:first + CHUNK, 0] = previous
        for n in range(1, SUB_BLOCK):
            step = metric[rows, WARM_UP + n, previous] + core_backward[:, n]
            previous = np.argmin(step, axis=1)
            decisions[first:first + CHUNK, n] = previous
    return decisions.reshape(-1), flags.reshape(-1)


def data_indices(line, precode):
    # (1+D) mod 4 undoes the transmit precoder, whose state starts at 0
    if not precode:
        return line
    return (line + np.concatenate([[0], line[:-1]])) % 4


def align(received, usable, transmitted, search):
    # Delay = sample index - transmit index, found on the first usable symbols
    start = int(np.argmax(usable))
    probe = np.arange(start, min(start + 2000, len(received)))
    probe = probe[usable[probe]]
    best = None
    for delay in range(-search, search + 1):
        source = probe - delay
        if source[0] < 0 or source[-1] >= len(transmitted):
            continue
        wrong = np.count_nonzero(received[probe] != transmitted[source])
        if best is None or wrong < best[1]:
            best = (delay, wrong)
    if best is None or best[1] > len(probe) // 4:
        sys.exit("no alignment between the decisions and the transmitted symbols")
    return best[0]


def main():
    parser = argparse.ArgumentParser(description="Floating-point FFE and MLSE symbol error rate of a sample dump.")
    parser.add_argument("dump", type=Path, help="sample dump written by the testbench")
    parser.add_argument("--taps", type=Path, default=CASES_DIR / "taps_lr.txt")
    parser.add_argument("--skip-blocks", type=int, default=0, help="blocks left out at the start")
    parser.add_argument("--rel-thr", type=float, default=20.0, help="reliability threshold")
    parser.add_argument("--search", type=int, default=4096, help="delay search range, symbols")
    args = parser.parse_args()

    taps = read_taps(args.taps)
    header, samples, valid, slices, transmitted = read_dump(args.dump)
    precode = bool(header.get("precode", [0])[0])
    lanes = samples.shape[1]

    x = undo_slice_errors(header, samples, slices).reshape(-1)
    usable = np.repeat(valid, lanes)
    usable[: args.skip_blocks * lanes] = False

    weights = np.array(taps["weights"]) / COEF_ONE
    y, good = ffe(x, usable, weights, int(taps["main"][0]))

    levels = np.array(taps["levels"])
    alpha = taps["feedback"][0] / FEEDBACK_ONE
    references = levels[None, :] + alpha * levels[:, None]

    # Sub-blocks sit on the 16-symbol grid of the blocks
    cores = np.arange(WARM_UP, len(y) - SUB_BLOCK - TRACEBACK + 1, SUB_BLOCK)
    covered = np.array([good[core - WARM_UP: core + SUB_BLOCK + TRACEBACK].all() for core in cores])
    cores = cores[covered]
    line, flags = mlse(y, references, cores, args.rel_thr)
    positions = (cores[:, None] + np.arange(SUB_BLOCK)[None, :]).reshape(-1)

    decided = np.full(len(y), -1)
    decided[positions] = line
    reliable = np.zeros(len(y), dtype=bool)
    reliable[positions] = ~flags
    counted = np.zeros(len(y), dtype=bool)
    counted[positions] = True

    # The precoder decode needs the previous decision as well
    if precode:
        counted[1:] &= counted[:-1]
        counted[0] = False
        received = (decided + np.concatenate([[0], decided[:-1]])) % 4
        unflagged = reliable & np.concatenate([[True], reliable[:-1]])
    else:
        received = decided
        unflagged = reliable

    sent = data_indices(transmitted, precode)
    delay = align(received, counted, sent, args.search)
    index = np.nonzero(counted)[0]
    index = index[(index - delay >= 0) & (index - delay < len(sent))]
    wrong = received[index] != sent[index - delay]

    symbols = len(index)
    errors = int(np.count_nonzero(wrong))
    flagged_wrong = int(np.count_nonzero(wrong & ~unflagged[index]))
    segment = 10000
    worst = max((np.count_nonzero(wrong[i:i + segment]) / len(wrong[i:i + segment])
                 for i in range(0, symbols, segment)), default=0.0)

    print(f"symbols {symbols} errors {errors} ser {errors / max(symbols, 1):.3e} delay {delay} "
          f"flagged_wrong {flagged_wrong} unflagged_wrong {errors - flagged_wrong} "
          f"flagged {int(np.count_nonzero(~unflagged[index]))}")
    if worst > 0.1:
        print(f"warning: a segment of {segment} symbols has {100 * worst:.0f} % errors, "
              "the sampling phase slipped or the run had not settled")


if __name__ == "__main__":
    main()
