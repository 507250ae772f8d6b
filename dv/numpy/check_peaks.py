#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import cmodel
import reference
import stimulus

FIRST_PEAK_LIMIT = 1.0
HEIGHT_LIMIT = 128.0
ORDER_MARGIN = 2.0 * HEIGHT_LIMIT
RULE_MARGIN = 2.0 / 256.0
PEAK_FRACS = (64, 128, 192)
SIGMAS = (0.0, 8.0, 32.0)
PAIRS_PER_SET = 60


def shifts(kind, count, rng):
    found = []
    while len(found) < count:
        if kind == "integer":
            shift = (4.0 * rng.integers(-11, 12), 4.0 * rng.integers(-5, 6))
        elif kind == "subpixel":
            shift = (0.5 * rng.integers(-88, 89), 0.5 * rng.integers(-40, 41))
            if shift[0] % 4.0 == 0.0 and shift[1] % 4.0 == 0.0:
                continue
        else:
            outside_x = rng.integers(0, 2)
            shift = (0.5 * rng.integers(-88, 89), 0.5 * rng.integers(-40, 41))
            if outside_x:
                shift = (rng.choice([-1.0, 1.0]) * rng.uniform(50.0, 60.0), shift[1])
            else:
                shift = (shift[0], rng.choice([-1.0, 1.0]) * rng.uniform(26.0, 30.0))
        found.append(shift)
    return found


def near_gate(mv_x, mv_y):
    return abs(abs(mv_x) - reference.RANGE_X) < 1.0 or abs(abs(mv_y) - reference.RANGE_Y) < 1.0


# the first valid double peak, or None where rounding in the model could change which it is
def clear_first(table):
    first = next((rank for rank, entry in enumerate(table[:cmodel.PEAKS]) if entry["valid"]), None)
    if first is None:
        return None
    if any(near_gate(entry["mv_x"], entry["mv_y"]) for entry in table[:first + 1]):
        return None
    height = table[first]["height"]
    if any(abs(entry["height"] - height) < ORDER_MARGIN
           for rank, entry in enumerate(table) if rank != first):
        return None
    return table[first]


def vector_error(found, target):
    if found is None:
        return np.inf
    return max(abs(found["mv_x"] - target[0]), abs(found["mv_y"] - target[1]))


def share(values, limit):
    return f"{100.0 * np.mean(values <= limit):.0f}%" if values.size else "-"


def quantile(values, q):
    return f"{np.quantile(values, q):.2f}" if values.size else "-"


def model_entries(peaks):
    return [peaks.peak[i] for i in range(cmodel.PEAKS) if peaks.peak[i].valid]


class Checker:
    def __init__(self, model):
        self.model = model
        self.failures = []

    def fail(self, text):
        self.failures.append(text)
        print(f"FAIL {text}")

    def expect(self, label, condition, detail=""):
        if not condition:
            self.fail(f"directed {label} {detail}".rstrip())

    # hand-built planes, with the results worked out from the rules by hand
    def directed(self):
        def plane(points):
            values = np.zeros((32, 32), dtype=np.int64)
            for (x, y), value in points.items():
                values[y % 32, x % 32] = value
            return values

        def single(x, y, left, right, up=0, down=0, centre=100000):
            return plane({(x, y): centre, (x - 1, y): left, (x + 1, y): right,
                          (x, y - 1): up, (x, y + 1): down})

        cases = [
            ("gate x -96 kept", single(12, 0, 0, 0), [(-96, 0)]),
            ("gate x -97 dropped", single(12, 0, 0, 30000), []),
            ("gate x 96 kept", single(20, 0, 0, 0), [(96, 0)]),
            ("gate x 97 dropped", single(20, 0, 30000, 0), []),
            ("gate y -48 kept", single(0, 6, 0, 0), [(0, -48)]),
            ("gate y -49 dropped", single(0, 6, 0, 0, 0, 30000), []),
            ("gate y 48 kept", single(0, 26, 0, 0), [(0, 48)]),
            ("gate y 49 dropped", single(0, 26, 0, 0, 30000, 0), []),
            ("fit half rounds away", single(3, 2, 55000, 65000), [(-25, -16)]),
            ("fit half rounds away negative", single(3, 2, 65000, 55000), [(-23, -16)]),
            ("fit below half", single(3, 2, 55001, 65000), [(-24, -16)]),
            ("fit limit four", single(3, 2, 0, 100000), [(-28, -16)]),
        ]
        for label, values, expected in cases:
            peaks = self.model.peaks(values, 0, 0)
            got = [(entry.mv_x, entry.mv_y) for entry in model_entries(peaks)]
            self.expect(label, got == expected, f"gives {got}, expected {expected}")

        # plateau, order, ties, height floor and compaction after the gate
        values = plane({(5, 5): 50000, (6, 5): 50000, (9, 1): 70000, (1, 5): 70000,
                        (2, 2): 90000, (14, 0): 95000, (25, 25): 2})
        peaks = self.model.peaks(values, 0, 0)
        got = [(entry.x, entry.y) for entry in model_entries(peaks)]
        self.expect("order and compaction", peaks.found == 4 and got == [(2, 2), (9, 1), (1, 5)],
                    f"gives found {peaks.found} and {got}")
        values = plane({(5, 5): 50000, (6, 5): 50000, (25, 25): 1})
        peaks = self.model.peaks(values, 0, 0)
        got = [(entry.x, entry.y) for entry in model_entries(peaks)]
        self.expect("plateau and height floor", got == [(5, 5)], f"gives {got}")

        # heights from the block shift, with the clamp
        values = plane({(0, 0): 2**19 - 1})
        peaks = self.model.peaks(values, -1, 0)
        self.expect("height clamp", peaks.peak[0].height == 65535, f"{peaks.peak[0].height}")
        peaks = self.model.peaks(plane({(4, 4): 4 * 1000 + 1}), 0, 0)
        self.expect("height scale", peaks.peak[0].height == 1000, f"{peaks.peak[0].height}")

        # zero test at its threshold: 128 * 1000 >> 8 = 500
        for rho_zero, expected in ((4 * 500, 1), (4 * 500 - 3, 0)):
            values = plane({(4, 4): 4 * 1000, (0, 0): rho_zero})
            peaks = self.model.peaks(values, 0, 128)
            self.expect(f"zero test at {rho_zero}", peaks.zero_pass == expected,
                        f"gives {peaks.zero_pass}")
        peaks = self.model.peaks(plane({(14, 0): 4 * 1000}), 0, 255)
        self.expect("zero test without a valid peak", peaks.zero_pass == 1)
        print(f"directed: {len(cases) + 7} planes")

    def pair(self, shift, sigma, rng):
        previous, current = stimulus.shifted_pair(rng, shift, sigma)
        stored, _, _ = self.model.window(previous)
        runs = {fraction: self.model.window(current, stored, fraction)[1]
                for fraction in PEAK_FRACS}
        plane = reference.phase_plane(current, previous)
        return runs, plane, reference.peaks(plane, cmodel.PEAKS + 1)

    def height_rule(self, label, runs, plane):
        first = None
        checked = 0
        for fraction in PEAK_FRACS:
            peaks = runs[fraction]
            entries = model_entries(peaks)
            if entries:
                first = plane[entries[0].y, entries[0].x]
            threshold = fraction / 256.0
            for entry in entries[1:]:
                ratio = plane[entry.y, entry.x] / first
                if abs(ratio - threshold) < RULE_MARGIN:
                    continue
                checked += 1
                model_keeps = entry.height >= (fraction * entries[0].height) >> 8
                if model_keeps != (ratio >= threshold):
                    self.fail(f"{label}: height rule at PEAK_FRAC {fraction} differs for the "
                              f"peak at ({entry.x}, {entry.y}), double ratio {ratio:.4f}")
            ratio = plane[0, 0] / first if entries else 1.0
            if entries and abs(ratio - threshold) < RULE_MARGIN:
                continue
            checked += 1
            if bool(peaks.zero_pass) != (ratio >= threshold):
                self.fail(f"{label}: zero test at PEAK_FRAC {fraction} gives {peaks.zero_pass}, "
                          f"double ratio {ratio:.4f}")
        return checked

    def run(self, seed):
        self.directed()
        rng = np.random.default_rng(seed)
        sets = []
        for kind in ("integer", "subpixel", "gate"):
            for sigma in SIGMAS:
                sets.append((kind, sigma, shifts(kind, PAIRS_PER_SET, rng)))

        print("first peak in half pels, larger component: model against double where the double")
        print("peak is clear, then model and double against the true vector inside the range")
        print(f"{'set':<9} {'sigma':>5} {'pairs':>5} {'clear':>5} {'median':>6} {'90%':>5} "
              f"{'max':>5} {'true <=1':>8} {'<=2':>5} {'max':>5} {'double <=1':>10} "
              f"{'height':>6} {'rules':>5}")
        for kind, sigma, chosen in sets:
            to_double = []
            model_to_true = []
            double_to_true = []
            height_error = 0.0
            rule_checks = 0
            clear_pairs = 0
            for shift in chosen:
                label = f"{kind} shift ({shift[0]:g}, {shift[1]:g}) sigma {sigma:g}"
                runs, plane, table = self.pair(shift, sigma, rng)
                entries = model_entries(runs[PEAK_FRACS[0]])
                true = (-2.0 * shift[0], -2.0 * shift[1])

                # range gate and heights of every entry
                for entry in entries:
                    if not reference.in_range(entry.mv_x, entry.mv_y):
                        self.fail(f"{label}: valid peak ({entry.mv_x}, {entry.mv_y}) out of range")
                    expected = plane[entry.y, entry.x] * reference.PERFECT_HEIGHT
                    height_error = max(height_error, abs(entry.height - expected))
                rule_checks += self.height_rule(label, runs, plane)

                # first peak against double
                model_first = None
                if entries:
                    model_first = {"x": entries[0].x, "y": entries[0].y,
                                   "mv_x": entries[0].mv_x, "mv_y": entries[0].mv_y}
                clear = clear_first(table)
                if clear is not None:
                    clear_pairs += 1
                    if model_first is None or (model_first["x"], model_first["y"]) != (
                            clear["x"], clear["y"]):
                        self.fail(f"{label}: first valid peak {model_first}, double at "
                                  f"({clear['x']}, {clear['y']})")
                    else:
                        error = vector_error(model_first, (clear["mv_x"], clear["mv_y"]))
                        to_double.append(error)
                        if error > FIRST_PEAK_LIMIT:
                            self.fail(f"{label}: first peak ({model_first['mv_x']}, "
                                      f"{model_first['mv_y']}) against double "
                                      f"({clear['mv_x']:.2f}, {clear['mv_y']:.2f})")

                # both against the true motion
                if kind != "gate" and reference.in_range(*true):
                    model_to_true.append(vector_error(model_first, true))
                    double_to_true.append(vector_error(reference.first_valid(table[:4]), true))

            to_double = np.array(to_double)
            model_to_true = np.array(model_to_true)
            double_to_true = np.array(double_to_true)
            print(f"{kind:<9} {sigma:>5g} {len(chosen):>5} {clear_pairs:>5} "
                  f"{quantile(to_double, 0.5):>6} {quantile(to_double, 0.9):>5} "
                  f"{quantile(to_double, 1.0):>5} {share(model_to_true, 1.0):>8} "
                  f"{share(model_to_true, 2.0):>5} {quantile(model_to_true, 1.0):>5} "
                  f"{share(double_to_true, 1.0):>10} {height_error:>6.1f} {rule_checks:>5}")
            if height_error > HEIGHT_LIMIT:
                self.fail(f"{kind} sigma {sigma:g}: height differs from double by {height_error:.1f}")
        print("height is the largest height error against double, where 32768 is a perfect match,")
        print("and rules counts the height-rule and zero-test decisions compared")
        return not self.failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--library", required=True)
    parser.add_argument("--seed", type=int, default=2)
    arguments = parser.parse_args()
    checker = Checker(cmodel.Model(arguments.library))
    passed = checker.run(arguments.seed)
    print(f"{'PASS' if passed else 'FAIL'} check_peaks: {len(checker.failures)} failures")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
