#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

CASES_DIR = Path(__file__).resolve().parents[1] / "tests" / "cases"

PI_STEPS = 128
LEVEL_SIGNS = np.array([-3, -1, 1, 3])
LEVEL_POWER = 5.0
COEF_ONE = 64
COEF_MIN = -256
COEF_MAX = 255
FEEDBACK_ONE = 128
ADC_MIN = -64
ADC_MAX = 63
FFE_MAX = 127

# Largest noiseless FFE target, |L3| * (1 + h), kept clear of the 8-bit rail
TARGET_CEILING = 108

VARIANTS = {
    "lr": {"taps": 24, "mains": range(1, 7), "feedback": 64, "noise": 1.0},
    "sr": {"taps": 8, "mains": range(0, 4), "feedback": None, "noise": 1.0},
}


# PULSE TABLE

def read_pulse(path):
    keys = {}
    values = []
    with open(path) as table:
        for line in table:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            if len(fields) == 2:
                keys[fields[0]] = int(fields[1])
            else:
                values.append(float(fields[0]))
    if keys.get("samples_per_ui") is None or keys.get("points") != len(values):
        sys.exit(f"{path}: malformed pulse table")
    return keys["samples_per_ui"], keys["start_ui"], np.array(values)


def cursors(pulse, phase_code):
    # Symbol-spaced samples h(i + code/128) with the same linear
    # interpolation as the testbench channel. Index 0 of the result is i =
    # start_ui, so cursor i sits at offset i - start_ui.
    samples_per_ui, start_ui, table = pulse
    position = phase_code * samples_per_ui / PI_STEPS
    base = int(np.floor(position))
    weight = position - base
    padded = np.concatenate([table, [0.0]])
    count = len(table) // samples_per_ui
    index = base + samples_per_ui * np.arange(count)
    return (1.0 - weight) * padded[index] + weight * padded[index + 1], -start_ui


def apply_tx_fir(values, origin, tx_taps, tx_main):
    # A_m = sum_j t_j a(m + main - j), so q[i] = sum_j t_j h[i + main - j]
    result = np.convolve(values, tx_taps)
    return result, origin + tx_main


# MMSE SOLUTION

class Equalizer:
    def __init__(self, response, origin, taps, main):
        self.response = response
        self.origin = origin
        self.taps = taps
        self.main = main

    def q(self, index):
        position = index + self.origin
        if 0 <= position < len(self.response):
            return self.response[position]
        return 0.0

    def autocorrelation(self, noise_power):
        lags = np.array([np.dot(self.response[: len(self.response) - lag], self.response[lag:])
                         for lag in range(self.taps)])
        matrix = LEVEL_POWER * lags[np.abs(np.subtract.outer(np.arange(self.taps), np.arange(self.taps)))]
        return matrix + noise_power * np.eye(self.taps)

    def cross(self, delay):
        # E[x(k+M-j) a(k-delay)] / E[a^2]
        return np.array([self.q(self.main - j + delay) for j in range(self.taps)])

    def solve(self, unit, noise_power, feedback):
        matrix = self.autocorrelation(noise_power)
        cursor = LEVEL_POWER * unit * self.cross(0)
        postcursor = LEVEL_POWER * unit * self.cross(1)
        if feedback is None:
            # Joint solution for the taps and the DFE tap
            system = np.zeros((self.taps + 1, self.taps + 1))
            system[: self.taps, : self.taps] = matrix
            system[: self.taps, self.taps] = -postcursor
            system[self.taps, : self.taps] = -postcursor
            system[self.taps, self.taps] = LEVEL_POWER * unit * unit
            solution = np.linalg.solve(system, np.concatenate([cursor, [0.0]]))
            weights, ratio = solution[: self.taps], solution[self.taps]
        else:
            ratio = feedback / FEEDBACK_ONE
            weights = np.linalg.solve(matrix, cursor + ratio * postcursor)
        return weights, ratio, self.mse(weights, unit, ratio, noise_power)

    def mse(self, weights, unit, ratio, noise_power):
        matrix = self.autocorrelation(noise_power)
        cross = LEVEL_POWER * unit * (self.cross(0) + ratio * self.cross(1))
        target_power = LEVEL_POWER * unit * unit * (1.0 + ratio * ratio)
        return weights @ matrix @ weights - 2.0 * weights @ cross + target_power

    def combined(self, weights):
        # g[d] is the weight of a(k-d) in y(k), returned for d = -first .. len - first
        first = self.taps
        delays = np.arange(-first, len(self.response))
        return delays, np.array([sum(weights[j] * self.q(self.main - j + d) for j in range(self.taps))
                                 for d in delays])


# EYE AND SCALE CHECKS

def worst_case_eye(delays, response, levels, feedback, coefficients):
    # Residual against the target after an exact decision feedback of h
    main = response[delays == 0][0]
    first = response[delays == 1][0]
    residual = response.copy()
    residual[delays == 0] = 0.0
    residual[delays == 1] = first - feedback / FEEDBACK_ONE * main
    isi = 3.0 * np.sum(np.abs(residual))
    quantization = 0.5 * np.sum(np.abs(coefficients)) / COEF_ONE + 0.5
    eyes = []
    for upper in range(1, 4):
        threshold = 0.5 * (levels[upper - 1] + levels[upper])
        eyes.append(min(main * LEVEL_SIGNS[upper] - threshold, threshold - main * LEVEL_SIGNS[upper - 1]))
    return min(eyes) - isi, min(eyes) - isi - quantization


def simulate(pulse, tx_taps, tx_main, phase_code, coefficients, main, levels, feedback, noise_rms,
             symbols, seed):
    # Integer datapath at VGA gain 1.0: ADC round and clip, FFE, 1-tap DFE
    rng = np.random.default_rng(seed)
    response, origin = apply_tx_fir(*cursors(pulse, phase_code), tx_taps, tx_main)
    data = rng.integers(0, 4, symbols)
    analog = np.convolve(LEVEL_SIGNS[data], response)[origin: origin + symbols]
    analog = analog + noise_rms * rng.standard_normal(symbols)
    adc = np.clip(np.rint(analog), ADC_MIN, ADC_MAX).astype(np.int64)
    taps = len(coefficients)
    padded = np.concatenate([np.zeros(taps, dtype=np.int64), adc, np.zeros(taps, dtype=np.int64)])
    # y(k) = sum_j c_j x(k + M - j)
    total = np.zeros(symbols, dtype=np.int64)
    for j, coefficient in enumerate(coefficients):
        total += coefficient * padded[taps + main - j: taps + main - j + symbols]
    ffe = np.clip((total + 32) >> 6, -128, FFE_MAX)

    # r(s,t) = L[t] + ((h L[s] + 64) >>> 7), th(s,t) = (r(s,t) + r(s,t+1)) >>> 1
    references = np.array([[levels[t] + ((feedback * levels[s] + 64) >> 7) for t in range(4)]
                           for s in range(4)])
    thresholds = (references[:, :3] + references[:, 1:]) >> 1
    decisions = np.zeros(symbols, dtype=np.int64)
    previous = 0
    for k in range(symbols):
        previous = int(np.count_nonzero(ffe[k] > thresholds[previous]))
        decisions[k] = previous
    settled = slice(2 * taps, symbols - 2 * taps)
    errors = int(np.count_nonzero(decisions[settled] != data[settled]))
    clipped = int(np.count_nonzero((analog < ADC_MIN - 0.5) | (analog > ADC_MAX + 0.5)))
    return errors, int(np.max(np.abs(ffe[settled]))), clipped


# TAP SEARCH

def design(pulse, variant, noise_rms, tx_taps, tx_main):
    params = VARIANTS[variant]
    taps = params["taps"]
    noise_power = noise_rms ** 2 + 1.0 / 12.0

    # cursor position and sampling phase by MMSE
    best = None
    for main in params["mains"]:
        for phase_code in range(PI_STEPS):
            response, origin = apply_tx_fir(*cursors(pulse, phase_code), tx_taps, tx_main)
            equalizer = Equalizer(response, origin, taps, main)
            weights, ratio, mse = equalizer.solve(32.0, noise_power, params["feedback"])
            if best is None or mse < best[0]:
                best = (mse, main, phase_code, equalizer, ratio)
    _, main, phase_code, equalizer, ratio = best

    feedback = params["feedback"]
    if feedback is None:
        feedback = int(np.clip(np.rint(ratio * FEEDBACK_ONE), 0, 100))
    # Levels -96, -32, 32, 96 unless the 1 + h target would then come too
    # close to the 8-bit rail
    unit = 32.0
    while 3.0 * unit * (1.0 + feedback / FEEDBACK_ONE) > TARGET_CEILING:
        unit -= 4.0
    weights, _, _ = equalizer.solve(unit, noise_power, feedback)

    coefficients = np.clip(np.rint(weights * COEF_ONE), COEF_MIN, COEF_MAX).astype(int)
    quantized = coefficients / COEF_ONE
    delays, response = equalizer.combined(quantized)
    gain = response[delays == 0][0]
    levels = [int(np.rint(gain * sign)) for sign in LEVEL_SIGNS]
    mse = equalizer.mse(quantized, gain, feedback / FEEDBACK_ONE, noise_power)
    return {
        "taps": taps, "main": main, "phase_code": phase_code, "feedback": feedback,
        "levels": levels, "coefficients": coefficients, "weights": weights,
        "unit": unit, "mse": mse, "delays": delays, "response": response,
        "clipped_taps": int(np.count_nonzero(np.abs(weights * COEF_ONE) > COEF_MAX + 0.5)),
    }


def write_taps(path, variant, result, noise_rms, tx_taps, tx_main):
    with open(path, "w") as out:
        out.write(f"# Generated by dv/scripts/ffe_taps.py --variant {variant}. Do not edit.\n")
        out.write(f"# MMSE at AWGN {noise_rms:g} codes rms, VGA gain 1.0, zero ppm. pi_code c samples at "
                  f"t = n + c/128 UI on the grid of pulse_{variant}.txt.\n")
        out.write(f"taps {result['taps']}\n")
        out.write(f"main {result['main']}\n")
        out.write(f"pi_code {result['phase_code']}\n")
        out.write(f"feedback {result['feedback']}\n")
        out.write("levels " + " ".join(str(level) for level in result["levels"]) + "\n")
        out.write("coefficients " + " ".join(str(c) for c in result["coefficients"]) + "\n")
        out.write("weights " + " ".join(f"{w * COEF_ONE:.4f}" for w in result["weights"]) + "\n")
        out.write(f"tx_fir {tx_main} " + " ".join(f"{t:g}" for t in tx_taps) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Compute the fixed FFE taps and levels of a variant.")
    parser.add_argument("--variant", choices=sorted(VARIANTS), required=True)
    parser.add_argument("--noise", type=float, help="AWGN at the ADC input, codes rms")
    parser.add_argument("--tx-fir", default="1.0",
                        help="Tx FIR taps, comma separated, earliest (precursor) first")
    parser.add_argument("--tx-main", type=int, default=0, help="index of the Tx main tap")
    parser.add_argument("--pulse", type=Path)
    parser.add_argument("--out", type=Path)
    parser.add_argument("--symbols", type=int, default=200000)
    args = parser.parse_args()

    noise_rms = VARIANTS[args.variant]["noise"] if args.noise is None else args.noise
    tx_taps = np.array([float(t) for t in args.tx_fir.split(",")])
    pulse = read_pulse(args.pulse or CASES_DIR / f"pulse_{args.variant}.txt")

    result = design(pulse, args.variant, noise_rms, tx_taps, args.tx_main)
    out = args.out or CASES_DIR / f"taps_{args.variant}.txt"
    write_taps(out, args.variant, result, noise_rms, tx_taps, args.tx_main)

    eye, eye_quantized = worst_case_eye(result["delays"], result["response"], result["levels"],
                                        result["feedback"], result["coefficients"])
    peak_output = 3.0 * np.sum(np.abs(result["response"])) + 0.5 * np.sum(np.abs(result["coefficients"])) / COEF_ONE
    clean = simulate(pulse, tx_taps, args.tx_main, result["phase_code"], result["coefficients"],
                     result["main"], result["levels"], result["feedback"], 0.0, args.symbols, 1)
    noisy = simulate(pulse, tx_taps, args.tx_main, result["phase_code"], result["coefficients"],
                     result["main"], result["levels"], result["feedback"], noise_rms, args.symbols, 2)
    settled = args.symbols - 4 * result["taps"]

    print(f"{out.name}: N {result['taps']} M {result['main']} pi_code {result['phase_code']} "
          f"h {result['feedback']} levels {result['levels']}")
    print(f"  coefficients {' '.join(str(c) for c in result['coefficients'])}")
    print(f"  MSE {result['mse']:.2f} codes^2 at {noise_rms:g} codes rms, inner half eye "
          f"{result['levels'][2]:.0f} / rms error {np.sqrt(result['mse']):.2f}")
    print(f"  noiseless worst-case eye margin {eye:.1f} codes (ISI only), {eye_quantized:.1f} codes "
          f"with ADC and FFE rounding")
    print(f"  worst-case |y| {peak_output:.0f}; simulated {args.symbols} symbols: noiseless max |y| "
          f"{clean[1]}, errors {clean[0]}; with noise max |y| {noisy[1]}, DFE symbol errors "
          f"{noisy[0]} ({noisy[0] / settled:.1e}), clipped ADC samples {noisy[2]}")

    failures = []
    if result["clipped_taps"]:
        failures.append(f"{result['clipped_taps']} coefficient(s) clipped to 9 bits")
    if eye_quantized <= 0.0:
        failures.append("noiseless eye closed")
    if clean[0]:
        failures.append("errors without noise")
    if clean[1] > TARGET_CEILING + 8:
        failures.append(f"noiseless FFE output reaches {clean[1]}")
    if failures:
        sys.exit("FAIL: " + ", ".join(failures))


if __name__ == "__main__":
    main()
