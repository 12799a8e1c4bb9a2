#!/usr/bin/env python3
"""Wrong-grouping rate of the carrier unit's two PM preamble searches, and the rates the pll tests expect."""

import math
import os
import shlex
import sys

import numpy as np

POLY, SEED = 0x00B400, 0x00ACE1
ORDER = (0, -1, 1, -2, 2)
TRIALS = 400_000
CHIP_TRIALS = 4_000
TESTS_LIST = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "pll", "tests.list")

# The carrier unit sums whole chips, so its data arm holds pi^2 / 8 times the fundamental's
# energy: Es_f/N0 = -10 dB is a data arm of -9.09 dB per symbol
ESF_DB = -10.0
DATA_ARM_AT_ESF_DB = ESF_DB + 10 * math.log10(math.pi ** 2 / 8)

# name, N, P, data-arm Es/N0 per symbol in dB
POINTS = [
    ("n16_p256", 16, 256, -10.0),
    ("n8_p512", 8, 512, -10.0),
    ("n4_p1024", 4, 1024, -10.0),
    ("n16_p256_esf", 16, 256, DATA_ARM_AT_ESF_DB),
    ("n4_p1024_esf", 4, 1024, DATA_ARM_AT_ESF_DB),
]


def preamble_bits(length):
    state, bits = SEED, []
    for _ in range(length):
        bits.append(-1.0 if state & 1 else 1.0)
        state = (state >> 1) ^ (POLY if state & 1 else 0)
    return np.array(bits)


def offsets(cycles):
    return ORDER if cycles >= 2 else ORDER[:3]


def halves(preamble):
    middle = preamble // 2
    return np.arange(1, middle - 2), np.arange(middle + 1, preamble - 2)


def weights(cycles, preamble, bits):
    """Chip weights of M_t for both halves and every total offset t of acquisition's grid."""
    length = 2 * cycles
    chips = 2 * cycles * (preamble + 1)
    alternate = np.where(np.arange(length) % 2, -1.0, 1.0)
    rows = []
    for symbols in halves(preamble):
        for total in offsets(cycles):
            row = np.zeros(chips + 4)
            for k in symbols:
                first = length * k + total + 2
                row[first:first + length] += bits[k] * alternate
            rows.append(row)
    return np.array(rows)


def chip_pattern(cycles, preamble, bits):
    length = 2 * cycles
    alternate = np.where(np.arange(length) % 2, -1.0, 1.0)
    pattern = np.zeros(2 * cycles * (preamble + 1) + 4)
    pattern[2:2 + length * preamble] = (bits[:preamble, None] * alternate[None, :]).ravel()
    return pattern


def choose(first, second, cycles):
    """The two searches of the tracking page on M_t of each half, columns in offsets() order."""
    table = offsets(cycles)
    reach = 2 if cycles >= 2 else 1
    score = np.abs(first.real) + np.abs(first.imag)
    # argmax keeps the first of equal scores, which is the tie order
    r1 = np.array(table)[np.argmax(score, axis=1)]

    combined = first + second
    score = np.abs(combined.real) + np.abs(combined.imag)
    chosen = np.zeros_like(r1)
    for start in table:
        rows = r1 == start
        if not rows.any():
            continue
        best = np.full(rows.sum(), -np.inf)
        for step in ORDER[:2 * reach + 1]:
            total = start + step
            if total not in table:
                continue
            value = score[rows, table.index(total)]
            better = value > best
            best = np.where(better, value, best)
            chosen[rows] = np.where(better, total, chosen[rows])
    return chosen


def gaussian_search(cycles, preamble, esn0_db, trials, rng):
    """Both searches on M_t drawn from their exact joint Gaussian law, perfect derotation."""
    bits = preamble_bits(preamble)
    rows = weights(cycles, preamble, bits)
    mean = rows @ chip_pattern(cycles, preamble, bits)
    variance = 2 * cycles / 10 ** (esn0_db / 10)
    factor = np.linalg.cholesky(rows @ rows.T + 1e-9 * np.eye(len(rows)))
    count = len(offsets(cycles))
    picks = []
    for start in range(0, trials, 50_000):
        batch = min(50_000, trials - start)
        noise = rng.normal(size=(batch, len(rows))) + 1j * rng.normal(size=(batch, len(rows)))
        values = mean + math.sqrt(variance / 2) * noise @ factor.T
        picks.append(choose(values[:, :count], values[:, count:], cycles))
    return np.concatenate(picks)


def chip_search(cycles, preamble, esn0_db, trials, rng):
    """The same on noisy chips, with D_r formed symbol by symbol and turned by -90 degrees."""
    bits = preamble_bits(preamble)
    pattern = chip_pattern(cycles, preamble, bits)
    sigma = math.sqrt(cycles / 10 ** (esn0_db / 10))
    length = 2 * cycles
    alternate = np.where(np.arange(length) % 2, -1.0, 1.0)
    table = offsets(cycles)
    picks = []
    for start in range(0, trials, 500):
        batch = min(500, trials - start)
        chips = 1j * pattern + sigma * (rng.normal(size=(batch, pattern.size)) +
                                        1j * rng.normal(size=(batch, pattern.size)))
        sums = []
        for symbols in halves(preamble):
            for total in table:
                index = (length * symbols + total + 2)[:, None] + np.arange(length)[None, :]
                data = (chips[:, index] * alternate).sum(axis=2)
                turned = data.imag - 1j * data.real
                sums.append(turned @ bits[symbols])
        sums = np.array(sums).T
        picks.append(choose(sums[:, :len(table)], sums[:, len(table):], cycles))
    return np.concatenate(picks)


def listed_rates():
    """+WRONG_RATE, +RATE_EARLY and +RATE_LATE of every pll_pm_search test, by its +POINT."""
    rates = {}
    with open(TESTS_LIST) as handle:
        for line in handle:
            words = shlex.split(line.split("#", 1)[0])
            if not words or not words[0].startswith("pll_pm_search"):
                continue
            args = dict(word[1:].split("=", 1) for word in words[4:] if "=" in word)
            rates[args["POINT"]] = (words[0], float(args["WRONG_RATE"]), float(args["RATE_EARLY"]),
                                    float(args["RATE_LATE"]))
    return rates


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
    rng = np.random.default_rng(20)
    listed = listed_rates()
    print(f"{'point':14} {'Es/N0 dB':>8} {'margin':>7} {'wrong':>8} {'-2':>8} {'-1':>8} {'+1':>8} {'+2':>8}")
    for name, cycles, preamble, esn0_db in POINTS:
        picks = gaussian_search(cycles, preamble, esn0_db, TRIALS, rng)
        rates = {total: float(np.mean(picks == total)) for total in (-2, -1, 1, 2)}
        wrong = float(np.mean(picks != 0))
        margin = math.sqrt(preamble * 10 ** (esn0_db / 10) / (2 * cycles))
        print(f"{name:14} {esn0_db:8.2f} {margin:7.2f} {wrong:8.5f} {rates[-2]:8.5f} {rates[-1]:8.5f} "
              f"{rates[1]:8.5f} {rates[2]:8.5f}")

        # Chip-level searches against the Gaussian law, where the rate is large enough to see
        if wrong > 0.01:
            chips = chip_search(cycles, preamble, esn0_db, CHIP_TRIALS, rng)
            seen = float(np.mean(chips != 0))
            spread = 3 * math.sqrt(wrong * (1 - wrong) / CHIP_TRIALS)
            result.check(abs(seen - wrong) <= spread,
                         f"{name}: chip-level searches wrong on {seen:.4f} of {CHIP_TRIALS}, "
                         f"Gaussian law {wrong:.4f} +- {spread:.4f}")

        if name in listed:
            test, listed_wrong, listed_early, listed_late = listed[name]
            for label, want, have in (("wrong", wrong, listed_wrong), ("-1", rates[-1], listed_early),
                                      ("+1", rates[1], listed_late)):
                spread = 3 * math.sqrt(max(want * (1 - want), 1e-6) / TRIALS) + 5e-5
                result.check(abs(have - want) <= spread,
                             f"{test}: listed rate {label} {have:.4f} against {want:.4f} +- {spread:.4f}")
    for name in listed:
        result.check(name in [point[0] for point in POINTS], f"{listed[name][0]}: point {name} is predicted")
    print(f"{result.passed} passed, {result.failed} failed")
    return 1 if result.failed or result.passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
