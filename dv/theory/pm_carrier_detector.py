#!/usr/bin/env python3
"""Slopes of the PM carrier detectors at the implementation-loss point (carrier arm at -5.8 dB)."""

import math
import sys

import numpy as np

ESN0_DB = 3.0
MOD_INDEX = 1.2
SYMBOLS = 2_000_000
STEP = 0.05

# Loop gains of the profile for a noise bandwidth Bn T: g1 = 2.4 wn, g2 = 1.1 wn^2, g3 = wn^3
G1_FACTOR = 2.4
G2_FACTOR = 1.1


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


def slope(detector, snr, rng):
    """Mean detector output per radian near zero phase error, for a unit carrier arm."""
    noise_rms = math.sqrt(1.0 / (2.0 * snr))
    means = []
    spreads = []
    for phase in (-STEP, STEP):
        noise = rng.standard_normal(SYMBOLS) + 1j * rng.standard_normal(SYMBOLS)
        output = detector(np.exp(1j * phase) + noise_rms * noise)
        means.append(np.mean(output))
        spreads.append(np.std(output) / math.sqrt(SYMBOLS))
    return (means[1] - means[0]) / (2 * STEP), math.hypot(*spreads) / (2 * STEP)


def main():
    rng = np.random.default_rng(20)
    result = Result()
    carrier_db = ESN0_DB + 10 * math.log10(math.cos(MOD_INDEX) ** 2)
    snr = 10 ** (carrier_db / 10)
    print(f"carrier arm {carrier_db:.2f} dB per symbol")

    detectors = {
        "sgn(C_i) C_q": lambda c: np.sign(c.real) * c.imag,
        "C_q": lambda c: c.imag,
        "atan(C_q / C_i)": lambda c: np.arctan(c.imag / c.real),
        "atan2(C)": np.angle,
    }
    slopes = {}
    for name, detector in detectors.items():
        value, spread = slope(detector, snr, rng)
        slopes[name] = value
        print(f"{name:16} slope {value:.3f} +- {spread:.3f} of abs(a)")

        # The sign detector against erf(A / (sigma sqrt 2)), and C_q against 1
        if name == "sgn(C_i) C_q":
            expected = math.erf(math.sqrt(snr))
            result.check(abs(value - expected) <= 4 * spread,
                         f"{name}: slope {value:.4f}, erf law {expected:.4f} +- {4 * spread:.4f}")
        if name == "C_q":
            result.check(abs(value - 1.0) <= 4 * spread, f"{name}: slope {value:.4f}, expected 1")

    # A third-order loop s^3 + K g1 s^2 + K g2 s + K g3 is stable for K g1 g2 > g3
    lowest = 1.0 / (G1_FACTOR * G2_FACTOR)
    print(f"third-order loop stable down to {lowest:.3f} of its gain")
    for name, value in slopes.items():
        print(f"{name:16} third-order loop {'stable' if value > lowest else 'unstable'}")
    result.check(slopes["C_q"] > lowest, "C_q keeps the tracking loop stable")

    print(f"{result.passed} passed, {result.failed} failed")
    return 1 if result.failed or result.passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
