#!/usr/bin/env python3
import argparse
import math
import sys

import numpy as np

import cmodel
import reference
import stimulus

LIMIT_DB = 60.0
NORMALIZE_TOLERANCE = 2.0**-12
COUNTS = {"random": 200, "impulse": 200, "constant": 50, "full_scale": 200,
          "low_level": 200, "textured": 200}
SWEEP_AMPLITUDES = (1000, stimulus.DEC_MAX)


def sqnr(expected, measured):
    signal = float(np.sum(np.abs(expected) ** 2))
    noise = float(np.sum(np.abs(measured - expected) ** 2))
    if noise == 0.0:
        return math.inf
    if signal == 0.0:
        return -math.inf
    return 10.0 * math.log10(signal / noise)


def class_windows(kind, seed):
    found = [(f"{kind} {i}", w) for i, w in enumerate(stimulus.windows(kind, COUNTS[kind], seed))]
    if kind == "impulse":
        for amplitude in SWEEP_AMPLITUDES:
            for index, w in enumerate(stimulus.impulse_sweep(amplitude)):
                found.append((f"impulse {amplitude} at ({index % 32}, {index // 32})", w))
    return found


class Checker:
    def __init__(self, model):
        self.model = model
        half = model.table("tsh_fft_window_coefficients", 16)
        self.window = reference.window_of_table(half)
        self.product = reference.product_of_table(half)
        top_bit = np.vectorize(lambda p: int(p).bit_length() - 1)(self.product)
        self.bands = np.maximum(0, top_bit - 16)
        self.failures = []

    def fail(self, text):
        self.failures.append(text)
        print(f"FAIL {text}")

    def tables(self):
        n = np.arange(16)
        e = np.arange(22)
        i = np.arange(32, 128)
        expected = {
            "tsh_fft_window_coefficients": np.rint(65536.0 * np.sin(np.pi * (n + 0.5) / 32) ** 2),
            "tsh_fft_twiddle_cos": np.rint(16384.0 * np.cos(2.0 * np.pi * e / 32)),
            "tsh_fft_twiddle_sin": np.rint(-16384.0 * np.sin(2.0 * np.pi * e / 32)),
            "tsh_corr_seed": np.rint(65536.0 * np.sqrt(32.0 / (i + 0.5))),
        }
        for name, values in expected.items():
            table = self.model.table(name, len(values))
            wrong = np.nonzero(table != values.astype(np.int64))[0]
            if wrong.size:
                self.fail(f"table {name}: entry {wrong[0]} is {table[wrong[0]]}, "
                          f"expected {int(values[wrong[0]])}")
        print(f"tables: {len(expected)} checked against their formulas")

    @staticmethod
    def input_plane(trace):
        return cmodel.complex_plane(trace.input) * 2.0**-trace.l0

    def ranges(self, label, trace):
        planes = {"input": (trace.input, 2**18, 2**18), "rows": (trace.rows, 2**19, 2**19 - 1),
                  "spectrum": (trace.spectrum, 2**19, 2**19 - 1),
                  "columns": (trace.columns, 2**19, 2**19 - 1),
                  "plane": (trace.plane, 2**19, 2**19 - 1)}
        for name, (points, low, high) in planes.items():
            values = np.ctypeslib.as_array(points).view(np.int32)
            if values.min() < -low or values.max() > high:
                self.fail(f"{label}: {name} leaves [{-low}, {high}]")
        largest = self.model.largest_internal()
        if largest >= 2**23:
            self.fail(f"{label}: a transform value of magnitude {largest} leaves 24 bits")

    # exact window input
    def window_input(self, label, samples, trace):
        deviation = samples.astype(np.int64) - (int(samples.sum()) >> 10)
        bound = max((int(np.abs(deviation[self.bands == j]).max()) << int(j + 1)
                     for j in np.unique(self.bands)), default=0)
        l0 = 33 - (bound.bit_length() - 1) if bound else 0
        expected = (deviation * self.product * 2**l0 + 2**31) >> 32
        measured = np.ctypeslib.as_array(trace.input).view(np.int32).reshape(32, 32, 2)
        if trace.l0 != l0:
            self.fail(f"{label}: L0 is {trace.l0}, expected {l0}")
        elif np.any(measured[..., 0] != expected) or np.any(measured[..., 1] != 0):
            y, x = np.argwhere((measured[..., 0] != expected) | (measured[..., 1] != 0))[0]
            self.fail(f"{label}: a0({x}, {y}) is {measured[y, x, 0]}, expected {expected[y, x]}")

    def normalization(self, label, trace, words):
        spectrum = cmodel.complex_plane(trace.spectrum)
        stored = cmodel.unpack_words(words) / 2.0**14
        nonzero = spectrum != 0
        if np.any(stored[~nonzero] != 0):
            self.fail(f"{label}: a zero spectrum point is stored as nonzero")
        error = np.abs(np.abs(stored[nonzero]) - 1.0)
        if error.size and error.max() > NORMALIZE_TOLERANCE:
            self.fail(f"{label}: normalized magnitude off by {error.max():.3g}")
        return float(error.max()) if error.size else 0.0

    def run(self, seed):
        self.tables()
        print(f"{'class':<11} {'windows':>7} {'forward min':>12} {'median':>8} "
              f"{'transform min':>14} {'inverse min':>12} {'median':>8}  worst forward window")
        worst_normalization = 0.0
        for number, kind in enumerate(stimulus.CLASSES):
            forward = []
            transform = []
            inverse = []
            labelled = class_windows(kind, seed + number)
            rng = np.random.default_rng(seed + 100 + number)
            for label, samples in labelled:
                self.model.largest_internal()
                words, _, trace = self.model.window(samples)
                measured = cmodel.complex_plane(trace.spectrum) * 2.0**(10 - trace.l0 - trace.l1)
                deviation = samples.astype(np.float64) - (int(samples.sum()) >> 10)
                forward.append((sqnr(np.fft.fft2(deviation * self.window), measured), label))
                transform.append(sqnr(np.fft.fft2(self.input_plane(trace)), measured))
                self.window_input(label, samples, trace)
                worst_normalization = max(worst_normalization,
                                          self.normalization(label, trace, words))

                # inverse path against another window of the same class
                other = labelled[rng.integers(0, len(labelled))][1]
                previous, _, _ = self.model.window(other)
                self.model.largest_internal()
                _, _, trace = self.model.window(samples, previous)
                cross = cmodel.complex_plane(trace.cross) / 2.0**17
                measured = cmodel.complex_plane(trace.plane) * 2.0**(-17 - trace.l3)
                inverse.append((sqnr(np.conj(np.fft.ifft2(cross)), measured), label))
                self.ranges(label, trace)

            forward_values = np.array([value for value, _ in forward])
            inverse_values = np.array([value for value, _ in inverse])
            worst = min(forward, key=lambda item: item[0])
            print(f"{kind:<11} {len(forward):>7} {forward_values.min():>12.1f} "
                  f"{np.median(forward_values):>8.1f} {min(transform):>14.1f} "
                  f"{inverse_values.min():>12.1f} "
                  f"{np.median(inverse_values):>8.1f}  {worst[1]}")
            for direction, values in (("forward", forward), ("inverse", inverse)):
                below = [label for value, label in values if value < LIMIT_DB]
                if below:
                    self.fail(f"{kind}: {direction} SQNR below {LIMIT_DB:.0f} dB in "
                              f"{len(below)} of {len(values)} windows, first {below[0]}")
        print(f"normalization: largest magnitude error {worst_normalization:.3g} "
              f"(limit {NORMALIZE_TOLERANCE:.3g})")
        return not self.failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--library", required=True)
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()
    checker = Checker(cmodel.Model(arguments.library))
    passed = checker.run(arguments.seed)
    print(f"{'PASS' if passed else 'FAIL'} check_fft: {len(checker.failures)} failures")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
