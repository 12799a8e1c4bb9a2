#!/usr/bin/env python3
"""Lock ratio of 64-symbol windows: the level table, and a PM window one chip off its grouping."""

import math
import sys

import numpy as np

WINDOW = 64
TRIALS = 100_000

# Level table of the tracking chapter: Es/N0, mean ratio, deviation, suggested threshold
TABLE = [(-3.0, 130, 12, 64), (0.0, 158, 9, 112), (3.0, 182, 6, 150), (6.0, 200, 5, 176),
         (10.0, 217, 3, 200)]

# Carrier-arm levels and modulation index of pll_pm_lock_after_chip_slip
SLIP_LEVELS = (19.0, 10.0, 6.0)
SLIP_INDEX = 0.9


class Result:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, text):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {text}")


def ratios(signal, esn0_db, rng):
    """256 proj / E per window, for symbols of unit amplitude on the in-phase rail plus signal_q."""
    sigma = math.sqrt(1.0 / (2.0 * 10 ** (esn0_db / 10)))
    shape = (TRIALS, WINDOW)
    z_i = 1.0 + sigma * rng.standard_normal(shape)
    z_q = signal(shape) + sigma * rng.standard_normal(shape)
    return 256.0 * z_i.sum(axis=1) / (np.abs(z_i) + np.abs(z_q)).sum(axis=1)


def threshold_for(esn0_db):
    chosen = TABLE[0][3]
    for level, _, _, threshold in TABLE:
        if esn0_db >= level:
            chosen = threshold
    return chosen


def main():
    rng = np.random.default_rng(22)
    result = Result()

    # Level table
    for level, mean, deviation, threshold in TABLE:
        value = ratios(lambda shape: np.zeros(shape), level, rng)
        print(f"{level:5.1f} dB: ratio {value.mean():6.1f} +- {value.std():4.1f}, "
              f"table {mean} +- {deviation}, below {threshold}: {np.mean(value < threshold):.2e}")
        result.check(abs(value.mean() - mean) <= 1.0, f"{level} dB: mean {value.mean():.1f}")
        result.check(abs(value.std() - deviation) <= 1.0, f"{level} dB: deviation {value.std():.1f}")
        result.check(threshold <= math.floor(value.mean() - 5 * value.std()) + 1,
                     f"{level} dB: threshold {threshold} above the mean less five deviations")

    # One chip off at N: the data arm leaks in quadrature, sin(m) (d(k+1) - d(k)) against
    # 2N cos(m) of carrier, both in chips
    for n in (1, 2):
        for level in SLIP_LEVELS:
            carrier = 2 * n * math.cos(SLIP_INDEX)
            leak = math.sin(SLIP_INDEX) / carrier

            def leaking(shape):
                bits = rng.choice((-1.0, 1.0), size=(shape[0], shape[1] + 1))
                return leak * (bits[:, 1:] - bits[:, :-1])

            threshold = threshold_for(level)
            clean = ratios(lambda shape: np.zeros(shape), level, rng)
            off = ratios(leaking, level, rng)
            print(f"N = {n}, carrier arm {level:4.1f} dB, threshold {threshold}: on its grouping "
                  f"{clean.mean():6.1f} +- {clean.std():4.1f} (below {np.mean(clean < threshold):.1e}), "
                  f"one chip off {off.mean():6.1f} +- {off.std():4.1f} (below {np.mean(off < threshold):.2f})")
            result.check(np.mean(clean < threshold) < 1e-4,
                         f"N = {n}, {level} dB: a window on its grouping fails {threshold}")
            if n == 1:
                result.check(np.mean(off < threshold) > 0.99,
                             f"N = {n}, {level} dB: a window one chip off passes {threshold}")

    print(f"{result.passed} passed, {result.failed} failed")
    return 1 if result.failed or result.passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
