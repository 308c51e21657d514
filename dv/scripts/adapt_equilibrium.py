#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import ffe_taps  # noqa: E402

CASES_DIR = Path(__file__).resolve().parents[1] / "tests" / "cases"
VARIANTS = {"lr": {"taps": 24, "main": 2, "cursor": 147}, "sr": {"taps": 8, "main": 1, "cursor": 169}}


# ADAPTED EQUILIBRIUM AT ONE PHASE
# The main tap and the first precursor are held; the other taps, the level unit G and the
# feedback G*h are the least-squares fit to y_k = G*(a_k + h*a_{k-1}), with decisions equal to
# the symbols. Returns the mean detector term per lane, G, h and the error power.
def equilibrium(pulse, variant, code, precursor, noise, symbols, seed):
    params = VARIANTS[variant]
    main = params["main"]
    rng = np.random.default_rng(seed)
    symbols_a = ffe_taps.LEVEL_SIGNS[rng.integers(0, 4, symbols)].astype(float)
    response, origin = ffe_taps.cursors(pulse, code)
    samples = np.convolve(symbols_a, response)[origin:origin + symbols]
    samples += noise * rng.standard_normal(symbols)

    def column(tap):
        return np.roll(samples, -(main - tap))

    held = params["cursor"] / 64 * column(main) + precursor / 64 * column(main - 1)
    free = [tap for tap in range(params["taps"]) if tap not in (main, main - 1)]
    matrix = np.column_stack([column(tap) for tap in free] + [-symbols_a, -np.roll(symbols_a, 1)])
    settled = slice(2 * params["taps"], symbols - 2 * params["taps"])
    solution, *_ = np.linalg.lstsq(matrix[settled], -held[settled], rcond=None)
    output = held + matrix[:, : len(free)] @ solution[: len(free)]
    unit, feedback = solution[-2], solution[-1]
    error = output - (unit * symbols_a + feedback * np.roll(symbols_a, 1))
    detector = error[1:] * symbols_a[:-1] - error[:-1] * symbols_a[1:]
    return np.mean(detector[settled]), unit, feedback / unit, np.mean(error[settled] ** 2)


def main():
    parser = argparse.ArgumentParser(
        description="Detector mean and levels of the adapted equalizer against the phase code.")
    parser.add_argument("--variant", choices=sorted(VARIANTS), required=True)
    parser.add_argument("--precursor", type=int, default=0, help="held first precursor tap")
    parser.add_argument("--pulse", type=Path)
    parser.add_argument("--noise", type=float, default=1.0, help="AWGN, codes rms")
    parser.add_argument("--symbols", type=int, default=40000)
    parser.add_argument("--step", type=int, default=8, help="phase codes between rows")
    args = parser.parse_args()

    pulse = ffe_taps.read_pulse(args.pulse or CASES_DIR / f"pulse_{args.variant}.txt")
    print("code  mean pd per lane  outer level  h      error power")
    for code in range(0, ffe_taps.PI_STEPS, args.step):
        detector, unit, ratio, power = equilibrium(pulse, args.variant, code, args.precursor,
                                                   args.noise, args.symbols, 3)
        print(f"{code:4d}  {detector:16.3f}  {3 * unit:11.1f}  {ratio:5.2f}  {power:11.2f}")


if __name__ == "__main__":
    main()
