#!/usr/bin/env python3
"""Carrier loop of the model against the linearized analysis.

The model program runs the model's carrier loop (bdg_track_model with the Costas detector of
dd_mode = 0) on BPSK symbols with AWGN and writes the true phase error of every symbol. The
linearized second-order loop with noise bandwidth Bn (per symbol) and a Costas detector has a
phase variance of Bn / (Es/N0) / S_L, with the squaring loss S_L = 1 / (1 + 1 / (2 Es/N0)).
"""

import math
import sys

import numpy as np

import model_build


def load(path):
    with open(path) as handle:
        return np.array([float(line) for line in handle if not line.startswith("#")])


def main():
    passed = failed = 0

    def check(ok, text):
        nonlocal passed, failed
        print(("pass: " if ok else "FAIL: ") + text)
        if ok:
            passed += 1
        else:
            failed += 1

    try:
        jitter = load(model_build.run("pll", "pll_jitter.txt", "+seed=31", "+symbols=300000",
                                      "+esn0=0", "+bn=0.001", "+order=2"))
        ramp = load(model_build.run("pll", "pll_ramp.txt", "+seed=32", "+symbols=1000000",
                                    "+esn0=0", "+bn=0.001", "+order=3", "+ramp=1e-7"))
    except RuntimeError as error:
        print(f"model program: {error}")
        print("0 passed, 1 failed")
        return 1

    # Jitter after settling, folded to the BPSK ambiguity of half a turn
    esn0 = 1.0
    bn = 0.001
    error = jitter[20000:]
    error = (error + math.pi / 2) % math.pi - math.pi / 2
    measured = float(np.sqrt(np.mean(error ** 2)))
    squaring_loss = 1.0 / (1.0 + 1.0 / (2.0 * esn0))
    predicted = math.sqrt(bn / esn0 / squaring_loss)
    check(abs(measured / predicted - 1.0) <= 0.20,
          f"Es/N0 0 dB, Bn 0.001: RMS phase error {measured:.4f} rad, linear prediction "
          f"{predicted:.4f} rad with squaring loss {squaring_loss:.3f} (within 20%)")
    check(abs(float(np.mean(error))) < 0.1 * predicted,
          f"mean phase error {float(np.mean(error)):.5f} rad is under a tenth of the RMS")

    # Doppler ramp of 1e-7 cycles per symbol squared over 1e6 symbols: no cycle slip, that is
    # the unwrapped error never leaves the half turn it started in
    unwrapped = np.unwrap(2.0 * ramp) / 2.0
    drift = float(np.max(np.abs(unwrapped - unwrapped[0])))
    check(drift < math.pi / 2,
          f"ramp 1e-7 cycles/symbol^2 over {len(ramp)} symbols: largest excursion {drift:.3f} rad, "
          f"a slip needs {math.pi / 2:.3f}")
    check(len(ramp) == 1000000, f"{len(ramp)} symbols of the ramp run written")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
