#!/usr/bin/env python3
"""PM acquisition check against theory: pair-cell detection and the chip-grouping search.

At the check's settings (Nsc = 4, P = 1,024, L = 32, N = 512, W = 64 chips, B = 255,
Es_f/N0 = -10 dB) the coherent sum over the preamble's Pc chips collects P Es_f/N0 through the
fundamental. A pair cell holds the whole of it at any chip offset, less the segment and bin
losses of the carrier offset, so it is noncentral chi-square with four degrees of freedom. We
average its detection probability at the testbench's threshold over uniform carrier offsets,
and simulate the carrier unit's preamble search on white chip noise to estimate how often it
regroups a correctly timed burst wrongly. Both count against the 95% of the check.
"""

import math
import sys

import numpy as np
from scipy import stats

CYCLES, PREAMBLE, SEGMENT, FFT, WINDOW, BINS = 4, 1024, 32, 512, 64, 255
ESF_N0 = 10 ** (-10.0 / 10)
DESIGN_FALSE_ALARM = 0.001
ALPHA = 2699
SEARCH_TRIALS = 4000
POLY, SEED = 0x00B400, 0x00ACE1


def preamble_signs():
    state, signs = SEED, []
    for _ in range(PREAMBLE):
        signs.append(-1.0 if state & 1 else 1.0)
        state = (state >> 1) ^ (POLY if state & 1 else 0)
    return np.array(signs)


def alpha():
    cells = (2 * WINDOW - 1) * min(FFT, 2 * BINS + 1)
    low, high = 1.0, 100.0
    for _ in range(60):
        middle = (low + high) / 2
        if cells * (1 + 2 * middle) * math.exp(-2 * middle) > DESIGN_FALSE_ALARM:
            low = middle
        else:
            high = middle
    return round(256 * high), cells


def detection():
    """Mean detection probability of the best pair cell over uniform carrier offsets."""
    chips = 2 * CYCLES * PREAMBLE
    segments = chips // SEGMENT
    # Noncentrality in units of the per-rail noise variance of a cell: 2 P Es_f/N0 at no loss
    full = 2 * PREAMBLE * ESF_N0
    # The CFAR reference is the mean pair cell, four per-rail variances
    threshold = 4 * ALPHA / 256
    probabilities = []
    for bins in np.linspace(-BINS, BINS, 2001):
        f = bins / (FFT * SEGMENT)
        segment_loss = (math.sin(math.pi * f * SEGMENT) / (SEGMENT * math.sin(math.pi * f))) ** 2 \
            if f != 0 else 1.0
        best = 0.0
        for bin_index in (math.floor(bins), math.floor(bins) + 1):
            delta = bins - bin_index
            if abs(delta) < 1e-12:
                straddle = 1.0
            else:
                straddle = (math.sin(math.pi * delta * segments / FFT) /
                            (segments * math.sin(math.pi * delta / FFT))) ** 2
            best = max(best, straddle)
        lam = full * segment_loss * best
        probabilities.append(stats.ncx2.sf(threshold, 4, lam))
    return float(np.mean(probabilities)), float(np.min(probabilities))


def grouping_errors(rng):
    """Preamble searches that leave a correctly timed burst on a wrong grouping."""
    signs = preamble_signs()
    length = 2 * CYCLES
    alternate = np.where(np.arange(length) % 2, -1.0, 1.0)
    pattern = (signs[:, None] * alternate[None, :]).ravel()
    sigma = math.sqrt(1.0 / (2 * ESF_N0 / length))
    symbols = np.arange(1, PREAMBLE - 2)
    wrong = 0
    for _ in range(SEARCH_TRIALS):
        noise = rng.normal(0.0, sigma, (2, pattern.size))
        chips = noise[0] + 1j * (pattern + noise[1])
        best, chosen = -1.0, 0
        for offset in (0, -1, 1, -2, 2):
            first = length * symbols + offset
            index = first[:, None] + np.arange(length)[None, :]
            data = (chips[index] * alternate[None, :]).sum(axis=1)
            metric = np.sum(signs[symbols] * data)
            value = abs(metric.real) + abs(metric.imag)
            if value > best:
                best, chosen = value, offset
        wrong += chosen != 0
    return wrong / SEARCH_TRIALS


class Result:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, text):
        print(("pass: " if ok else "FAIL: ") + text)
        if ok:
            self.passed += 1
        else:
            self.failed += 1


def main():
    result = Result()
    computed, cells = alpha()
    result.check(computed == ALPHA,
                 f"alpha {computed}/256 for {cells} pair cells at a design rate of {DESIGN_FALSE_ALARM}"
                 f" (testbench {ALPHA})")
    mean, worst = detection()
    rate = grouping_errors(np.random.default_rng(7))
    sigma = math.sqrt(max(rate * (1 - rate), 1e-4) / SEARCH_TRIALS)
    result.check(rate < 0.03,
                 f"grouping search wrong on {rate:.4f} of correctly timed bursts "
                 f"({SEARCH_TRIALS} searches on white chip noise, sigma {sigma:.4f}), under 0.03")
    predicted = mean * (1 - rate)
    result.check(predicted >= 0.95,
                 f"predicted detection with the right grouping {predicted:.4f} (pair cell {mean:.4f}, "
                 f"worst carrier offset {worst:.4f}), target 0.95")
    print(f"{result.passed} passed, {result.failed} failed")
    return 1 if result.failed else 0


if __name__ == "__main__":
    sys.exit(main())
