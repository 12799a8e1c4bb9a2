#!/usr/bin/env python3
"""PM preamble loop with the carrier check at the implementation-loss point, and the grouping search's region."""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import pm_search  # noqa: E402

# Implementation-loss point: Es/N0 3 dB, m = 1.2 rad, carrier arm cos^2(m) Es/N0 per symbol
CARRIER_DB = 3.0 + 10 * math.log10(math.cos(1.2) ** 2)
PREAMBLE = 512
CHECK = 64
LOOP_DELAY = 8
BN = 0.005
FREQ_ERROR = 3.5e-3  # 0.3 bin in radians per symbol
NOISY_BURSTS = 300
SEARCH_TRIALS = 100_000

# (N, P) at the edge of the preamble length that N allows, and P Es_f/N0 / N
SEARCH_POINTS = [(1, 256), (2, 1024), (4, 1024), (8, 512), (16, 256)]
REGION_X = (12.0, 20.0)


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


def preamble_loop(seed_phase, freq_error, noise_rms, rng, check=True):
    """Phase error per symbol of the preamble loop, for a batch of bursts (one per seed phase)."""
    wn = BN / 0.7845
    g1, g2 = 2.4 * wn, 1.1 * wn * wn
    bursts = seed_phase.size
    theta = np.zeros(bursts)
    freq = np.zeros(bursts)
    errors = np.zeros((LOOP_DELAY, bursts))
    phase = np.zeros((PREAMBLE, bursts))
    carrier_sum = np.zeros(bursts, dtype=complex)
    sign = np.ones(bursts)
    for k in range(PREAMBLE):
        if k >= LOOP_DELAY:
            theta += freq + g1 * errors[k % LOOP_DELAY]
            freq += g2 * errors[k % LOOP_DELAY]
        # The check's half turn is kept as a sign on the arm, which is the same as turning the NCO
        phase[k] = seed_phase + freq_error * k - theta
        arm = np.exp(1j * phase[k])
        if noise_rms > 0:
            arm = arm + noise_rms * (rng.standard_normal(bursts) + 1j * rng.standard_normal(bursts))
        if k < CHECK or not check:
            error = np.where(arm.real >= 0, 1.0, -1.0) * arm.imag
            carrier_sum += arm
        else:
            error = sign * arm.imag
        if k == CHECK - 1 and check:
            sign = np.where(carrier_sum.real < 0, -1.0, 1.0)
        errors[k % LOOP_DELAY] = error
    # Phase error against the stable point the loop ends on
    window = phase[PREAMBLE - PREAMBLE // 2:]
    if check:
        window = window + np.where(sign < 0, math.pi, 0.0)
    else:
        window = window + np.where(np.cos(window.mean(axis=0)) < 0, math.pi, 0.0)
    return np.angle(np.exp(1j * window))


def losses(window):
    amplitude = np.abs(np.exp(1j * window).mean(axis=0))
    projection = np.abs(np.cos(window).mean(axis=0))
    return -20 * np.log10(amplitude), -20 * np.log10(projection)


def main():
    result = Result()
    rng = np.random.default_rng(31)

    # Noise-free, every seed phase, both signs of the frequency error
    seeds = np.linspace(-math.pi, math.pi, 181)
    worst_level = worst_move = worst_amplitude = worst_projection = 0.0
    for freq_error in (FREQ_ERROR, -FREQ_ERROR):
        window = preamble_loop(seeds, freq_error, 0.0, rng)
        amplitude, projection = losses(window)
        worst_level = max(worst_level, float(np.abs(window).max()))
        worst_move = max(worst_move, float((window.max(axis=0) - window.min(axis=0)).max()))
        worst_amplitude = max(worst_amplitude, float(amplitude.max()))
        worst_projection = max(worst_projection, float(projection.max()))
    window = preamble_loop(np.zeros(1), FREQ_ERROR, 0.0, rng)
    print(f"noise-free, seed phase right: error {window[0, 0]:.3f} rad at symbol {PREAMBLE // 2}, "
          f"{window[-1, 0]:.3f} rad at symbol {PREAMBLE - 1}")
    print(f"noise-free, every seed phase: error within {worst_level:.3f} rad, moving by at most "
          f"{worst_move:.3f} rad, complex amplitude loss {worst_amplitude:.4f} dB, "
          f"projection loss {worst_projection:.3f} dB")
    result.check(worst_amplitude < 0.05, "noise-free complex amplitude loss under 0.05 dB")

    # Noise of the point, random seed phase, with the carrier check and with sgn(a_i) a_q throughout
    noise_rms = math.sqrt(1.0 / (2.0 * 10 ** (CARRIER_DB / 10)))
    seeds = rng.uniform(-math.pi, math.pi, NOISY_BURSTS)
    frequency = np.where(rng.uniform(size=NOISY_BURSTS) < 0.5, FREQ_ERROR, -FREQ_ERROR)
    figures = {}
    for check in (True, False):
        amplitude, _ = losses(preamble_loop(seeds, frequency, noise_rms, rng, check))
        figures[check] = (float(amplitude.mean()), float(amplitude.max()))
        print(f"{'carrier check' if check else 'sgn(a_i) a_q throughout'}, {NOISY_BURSTS} bursts at "
              f"{CARRIER_DB:.1f} dB: complex amplitude loss {figures[check][0]:.3f} dB on average, "
              f"{figures[check][1]:.3f} dB at most")
    result.check(figures[True][0] < 0.1 and figures[True][1] < 0.5,
                 "carrier check: amplitude loss under 0.1 dB on average and 0.5 dB at most")
    result.check(figures[True][0] < figures[False][0], "carrier check better than sgn(a_i) a_q throughout")

    # Grouping search at P Es_f/N0 / N = 12 and 20
    search_rng = np.random.default_rng(5)
    for cycles, preamble in SEARCH_POINTS:
        rates = []
        for x in REGION_X:
            data_db = 10 * math.log10(x * cycles / preamble) + 10 * math.log10(math.pi ** 2 / 8)
            picks = pm_search.gaussian_search(cycles, preamble, data_db, SEARCH_TRIALS, search_rng)
            rates.append(float(np.mean(picks != 0)))
        print(f"search N={cycles:2d} P={preamble:5d}: wrong {rates[0]:.4f} at x = {REGION_X[0]:.0f}, "
              f"{rates[1]:.4f} at x = {REGION_X[1]:.0f}")
        result.check(rates[0] <= 0.05, f"N={cycles} P={preamble}: at most 5% wrong at x = {REGION_X[0]:.0f}")
    print(f"{result.passed} passed, {result.failed} failed")
    return 1 if result.failed or result.passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
