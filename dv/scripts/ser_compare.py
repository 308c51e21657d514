#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import ser_model  # noqa: E402

TEST_NAME = "ser_lr"
RATIO_LIMIT = 1.5
MODEL_SER_LOW = 5.0e-5
MODEL_SER_HIGH = 2.0e-4
MIN_MODEL_ERRORS = 100
MIN_SYMBOLS = 1_000_000
ROWS_PER_PASS = 65536


def model_decisions(taps, weights, header, samples, valid, slices, relative_threshold):
    # Floating-point FFE and MLSE over every block of the dump
    lanes = samples.shape[1]
    x = ser_model.undo_slice_errors(header, samples, slices).reshape(-1)
    usable = np.repeat(valid, lanes)
    y, good = ser_model.ffe(x, usable, weights, int(taps["main"][0]))

    levels = np.array(taps["levels"])
    alpha = taps["feedback"][0] / ser_model.FEEDBACK_ONE
    references = levels[None, :] + alpha * levels[:, None]

    cores = np.arange(ser_model.WARM_UP, len(y) - ser_model.SUB_BLOCK - ser_model.TRACEBACK + 1,
                      ser_model.SUB_BLOCK)
    covered = np.array([good[core - ser_model.WARM_UP: core + ser_model.SUB_BLOCK + ser_model.TRACEBACK].all()
                        for core in cores])
    cores = cores[covered]
    line, _ = ser_model.mlse(y, references, cores, relative_threshold)
    positions = (cores[:, None] + np.arange(ser_model.SUB_BLOCK)[None, :]).reshape(-1)

    decided = np.full(len(y), -1)
    decided[positions] = line
    counted = np.zeros(len(y), dtype=bool)
    counted[positions] = True
    return decided, counted


def least_squares_weights(taps, header, samples, valid, slices, transmitted, delay, first, count):
    # MMSE FFE for the run as sampled: the transmitted symbols of the counted range give the
    # target L[a_k] + alpha L[a_(k-1)], with the levels and feedback tap of the taps file
    lanes = samples.shape[1]
    x = ser_model.undo_slice_errors(header, samples, slices).reshape(-1)
    usable = np.repeat(valid, lanes)
    main = int(taps["main"][0])
    ntaps = len(taps["weights"])
    levels = np.array(taps["levels"])
    alpha = taps["feedback"][0] / ser_model.FEEDBACK_ONE

    sent = np.arange(max(first, 1), first + count)
    position = sent + delay
    keep = (sent < len(transmitted)) & (position + main - ntaps + 1 >= 0) & (position + main < len(x))
    sent, position = sent[keep], position[keep]
    offsets = main - np.arange(ntaps)

    correlation = np.zeros((ntaps, ntaps))
    cross = np.zeros(ntaps)
    rows_used = 0
    for start in range(0, len(position), ROWS_PER_PASS):
        index = position[start:start + ROWS_PER_PASS, None] + offsets[None, :]
        symbols = sent[start:start + ROWS_PER_PASS]
        good = usable[index].all(axis=1)
        regressors = x[index[good]]
        symbols = symbols[good]
        target = levels[transmitted[symbols]] + alpha * levels[transmitted[symbols - 1]]
        correlation += regressors.T @ regressors
        cross += regressors.T @ target
        rows_used += len(symbols)
    return np.linalg.solve(correlation, cross), rows_used


def rtl_field(header, key):
    if key not in header:
        return None
    return int(header[key][0])


def main():
    parser = argparse.ArgumentParser(description="RTL symbol error rate against the floating-point model.")
    parser.add_argument("dump", type=Path, help="sample dump written by the ser_lr test of the top-level testbench")
    parser.add_argument("--taps", type=Path, default=ser_model.CASES_DIR / "taps_lr.txt")
    parser.add_argument("--rel-thr", type=float, default=20.0, help="reliability threshold")
    parser.add_argument("--search", type=int, default=4096, help="delay search range, symbols")
    parser.add_argument("--measured", action="store_true",
                        help="report the ratio without its limit, as on the channels of other loss")
    args = parser.parse_args()

    failures = []
    taps = ser_model.read_taps(args.taps)
    header, samples, valid, slices, transmitted = ser_model.read_dump(args.dump)
    if bool(header.get("precode", [0])[0]):
        failures.append("the dump is precoded, the comparison covers plain PAM4 only")

    first = rtl_field(header, "rtl_first")
    rtl_symbols = rtl_field(header, "rtl_symbols")
    rtl_errors = rtl_field(header, "rtl_errors")
    if first is None or rtl_symbols is None or rtl_errors is None:
        print(f"TEST {TEST_NAME} FAILED: the dump has no RTL count, the bench did not finish")
        return 1

    weights = np.array(taps["weights"]) / ser_model.COEF_ONE
    decided, counted = model_decisions(taps, weights, header, samples, valid, slices, args.rel_thr)
    delay = ser_model.align(decided, counted, transmitted, args.search)

    # Against adapted RTL taps the model uses the MMSE taps of the run, found on the delay of the
    # taps file's decisions
    if rtl_field(header, "rtl_adapted"):
        weights, rows = least_squares_weights(taps, header, samples, valid, slices, transmitted, delay,
                                              first, rtl_symbols)
        print(f"model taps, least squares over {rows} symbols: "
              + " ".join(f"{ser_model.COEF_ONE * weight:.2f}" for weight in weights))
        decided, counted = model_decisions(taps, weights, header, samples, valid, slices, args.rel_thr)
        fitted_delay = ser_model.align(decided, counted, transmitted, args.search)
        if fitted_delay != delay:
            print(f"TEST {TEST_NAME} FAILED: the fitted taps move the delay from {delay} to {fitted_delay}")
            return 1

    # Exactly the transmit symbols the bench counted
    sent_index = np.arange(first, first + rtl_symbols)
    position = sent_index + delay
    inside = (sent_index < len(transmitted)) & (position >= 0) & (position < len(decided))
    if not inside.all() or not counted[position].all():
        missing = int(np.count_nonzero(~inside)) if not inside.all() else \
            int(np.count_nonzero(~counted[position]))
        print(f"TEST {TEST_NAME} FAILED: the model cannot decide {missing} of the "
              f"{rtl_symbols} counted symbols")
        return 1
    model_errors = int(np.count_nonzero(decided[position] != transmitted[sent_index]))

    rtl_ser = rtl_errors / rtl_symbols if rtl_symbols else 0.0
    model_ser = model_errors / rtl_symbols if rtl_symbols else 0.0
    ratio = rtl_ser / model_ser if model_ser > 0 else float("inf")
    print(f"symbols {rtl_symbols} delay {delay}")
    print(f"RTL   errors {rtl_errors} ser {rtl_ser:.3e}")
    print(f"model errors {model_errors} ser {model_ser:.3e}")
    print(f"ratio {ratio:.3f}")

    if rtl_symbols < MIN_SYMBOLS:
        failures.append(f"{rtl_symbols} symbols, at least {MIN_SYMBOLS} are needed")
    if model_errors < MIN_MODEL_ERRORS:
        failures.append(f"{model_errors} model errors, at least {MIN_MODEL_ERRORS} are needed for a ratio")
    if not MODEL_SER_LOW <= model_ser <= MODEL_SER_HIGH:
        failures.append(f"model SER {model_ser:.3e} outside {MODEL_SER_LOW:.0e} to {MODEL_SER_HIGH:.0e}")
    if not args.measured and not ratio <= RATIO_LIMIT:
        failures.append(f"RTL SER above {RATIO_LIMIT} times the model's")

    summary = f"RTL SER {rtl_ser:.3e}, model SER {model_ser:.3e}, ratio {ratio:.3f}, {rtl_symbols} symbols"
    if args.measured:
        summary += ", ratio measured without a limit"
    if failures:
        print(f"TEST {TEST_NAME} FAILED: {'; '.join(failures)} ({summary})")
        return 1
    print(f"TEST {TEST_NAME} PASSED ({summary})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
