#!/usr/bin/env python3
"""Carrier loop of the model and of the specified loop equations against the linearized analysis.

The model program runs the model's carrier loop (bdg_track_model with the Costas detector of
dd_mode = 0) on BPSK symbols with AWGN and writes the true phase error of every symbol. A Costas
BPSK loop of noise bandwidth Bn (per symbol) has a linearized phase variance of
Bn / (Es/N0) / S_L with the squaring loss S_L = 1 / (1 + 1 / (2 Es/N0)). Bn is not taken from the
design rule but computed from the gains and the update equations of each loop, because the loop
delay of the carrier unit widens the loop.
"""

import math
import sys

import numpy as np

import model_build

LOOP_DELAY = 8


def load(path):
    """Phase errors of a model run and the gains from its header line."""
    gains = {}
    values = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                words = line[1:].split()
                gains = {key: float(value) for key, value in zip(words[::2], words[1::2])}
            else:
                values.append(float(line))
    return np.array(values), gains


def impulse_bandwidth(step, gains, count=60000):
    """Half the sum of the squared phase response to a unit impulse at the detector."""
    state = [0.0, 0.0, 0.0]
    total = 0.0
    history = []
    for k in range(count):
        theta = step(state, gains, history, k)
        history.append((1.0 if k == 0 else 0.0) - theta)
        total += theta * theta
    return total / 2.0


def model_step(state, gains, history, k):
    """bdg_track_model: the error of symbol k moves the phase of symbol k + 1."""
    if k > 0:
        error = history[k - 1]
        state[2] += gains[2] * error
        state[1] += gains[1] * error + state[2]
        state[0] += gains[0] * error + state[1]
    return state[0]


def spec_step(state, gains, history, k):
    """Carrier unit: the error of symbol k - 8 updates theta, F and R at symbol k."""
    if k > 0:
        error = history[k - LOOP_DELAY] if k >= LOOP_DELAY else 0.0
        theta, freq, rate = state
        state[0] = theta + freq + gains[0] * error
        state[1] = freq + rate + gains[1] * error
        state[2] = rate + gains[2] * error
    return state[0]


def third_order(bn):
    wn = bn / 0.7845
    return [2.4 * wn, 1.1 * wn * wn, wn ** 3]


def spec_gains(bn):
    """The usual third-order design with wn corrected until the delayed loop has bandwidth bn."""
    wn = bn / 0.7845
    for _ in range(4):
        gains = [2.4 * wn, 1.1 * wn * wn, wn ** 3]
        wn *= bn / impulse_bandwidth(spec_step, gains)
    return [2.4 * wn, 1.1 * wn * wn, wn ** 3]


def spec_loop(gains, esn0, count, ramp, seed):
    """The carrier unit's loop equations in floating point, Costas BPSK detector at unit amplitude.

    Returns the phase error (radians) of every symbol, NCO phase minus carrier phase.
    """
    rng = np.random.default_rng(seed)
    sigma = math.sqrt(0.5 / esn0)
    data = rng.choice([-1.0, 1.0], count)
    noise_i = rng.normal(0.0, sigma, count).tolist()
    noise_q = rng.normal(0.0, sigma, count).tolist()
    k = np.arange(count, dtype=float)
    carrier = (2.0 * math.pi * (0.05 + 0.5 * ramp * k * k)).tolist()
    g1, g2, g3 = gains
    theta = carrier[0]
    freq = rate = 0.0
    detector = [0.0] * LOOP_DELAY
    error = [0.0] * count
    for j in range(count):
        if j > 0:
            delayed = detector[j % LOOP_DELAY] if j >= LOOP_DELAY else 0.0
            theta, freq, rate = theta + freq + g1 * delayed, freq + rate + g2 * delayed, rate + g3 * delayed
        offset = carrier[j] - theta
        z_i = data[j] * math.cos(offset) + noise_i[j]
        z_q = data[j] * math.sin(offset) + noise_q[j]
        detector[j % LOOP_DELAY] = z_i * z_q
        error[j] = theta - carrier[j]
    return np.array(error)


def fold(error):
    """Phase error modulo the BPSK ambiguity of half a turn."""
    return (error + math.pi / 2) % math.pi - math.pi / 2


def longest_excursion(error):
    """Largest distance of the unwrapped error from its value at the first symbol."""
    unwrapped = np.unwrap(2.0 * error) / 2.0
    return float(np.max(np.abs(unwrapped - unwrapped[0])))


def main():
    passed = failed = 0

    def check(ok, text):
        nonlocal passed, failed
        print(("pass: " if ok else "FAIL: ") + text)
        if ok:
            passed += 1
        else:
            failed += 1

    esn0 = 1.0
    bn = 0.001
    squaring_loss = 1.0 / (1.0 + 1.0 / (2.0 * esn0))

    def jitter_check(name, error, bandwidth):
        error = fold(error[20000:])
        measured = float(np.sqrt(np.mean(error ** 2)))
        mean = float(np.mean(error))
        predicted = math.sqrt(bandwidth / esn0 / squaring_loss)
        check(abs(measured / predicted - 1.0) <= 0.20,
              f"{name}, Es/N0 0 dB, Bn {bandwidth:.6f}: RMS phase error {measured:.4f} rad, "
              f"linear prediction {predicted:.4f} rad with squaring loss {squaring_loss:.3f}, "
              f"ratio {measured / predicted:.3f} (within 20%)")
        check(abs(mean) < 0.1 * predicted,
              f"{name}: mean phase error {mean:.5f} rad is under a tenth of the prediction")

    try:
        runs = {
            "second": load(model_build.run("pll", "pll_jitter.txt", "+seed=31", "+symbols=300000",
                                           "+esn0=0", "+bn=0.001", "+order=2")),
            "third": load(model_build.run("pll", "pll_jitter3.txt", "+seed=33", "+symbols=300000",
                                          "+esn0=0", "+bn=0.001", "+order=3")),
            "ramp": load(model_build.run("pll", "pll_ramp.txt", "+seed=32", "+symbols=1000000",
                                         "+esn0=0", "+bn=0.001", "+order=3", "+ramp=1e-7")),
        }
    except RuntimeError as error:
        print(f"model program: {error}")
        print("0 passed, 1 failed")
        return 1

    # Model loop, its own bandwidth from the gains it used
    for order in ("second", "third"):
        error, gains = runs[order]
        bandwidth = impulse_bandwidth(model_step, [gains["g1"], gains["g2"], gains["g3"]])
        jitter_check(f"model, {order} order", error, bandwidth)

    # Specified loop with the loop delay, design rule against corrected gains
    nominal = impulse_bandwidth(spec_step, third_order(bn))
    gains = spec_gains(bn)
    corrected = impulse_bandwidth(spec_step, gains)
    check(abs(corrected / bn - 1.0) < 0.001,
          f"specified loop: the design rule gives Bn {nominal:.6f} with the loop delay of "
          f"{LOOP_DELAY}, the corrected gains {corrected:.6f}")
    jitter_check("specified loop, third order", spec_loop(gains, esn0, 300000, 0.0, 34), corrected)

    # Doppler ramp of 1e-7 cycles per symbol squared over 1e6 symbols: no cycle slip, that is
    # the unwrapped error never leaves the half turn it started in
    ramp, _ = runs["ramp"]
    drift = longest_excursion(ramp)
    check(drift < math.pi / 2,
          f"model ramp 1e-7 cycles/symbol^2 over {len(ramp)} symbols: largest excursion "
          f"{drift:.3f} rad, a slip needs {math.pi / 2:.3f}")
    check(len(ramp) == 1000000, f"{len(ramp)} symbols of the model's ramp run written")
    ramp = spec_loop(gains, esn0, 1000000, 1e-7, 35)
    drift = longest_excursion(ramp)
    check(drift < math.pi / 2,
          f"specified loop ramp 1e-7 cycles/symbol^2 over {len(ramp)} symbols: largest excursion "
          f"{drift:.3f} rad, a slip needs {math.pi / 2:.3f}")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
