#!/usr/bin/env python3
"""Residual-carrier PM: the loop harness's stimulus, gains and prediction against the linear analysis.

The stimulus is built as in dv/loop/loop_pm_gen_pkg.sv: BPSK symbols of 2N chips on a square-wave
subcarrier, phase-modulated with index m, through the same Blackman-windowed sinc filter (cutoff
0.8 cycles per chip, 8 chips either side) at two samples per chip, with white noise through that
filter. The residual-carrier loop is the carrier unit's third-order loop with the loop delay of 8
symbols, updated once per symbol from the sum C of the symbol's on-time chips, in floating point.
"""

import math
import sys

import numpy as np

from pll_jitter import LOOP_DELAY, impulse_bandwidth, spec_step

PREFILTER_SPAN = 4
PREFILTER_CUTOFF = 1.6
RAIL_AMPLITUDE = 6.0 * 100.0

# Front end's PM compensation FIR (half taps / 2^16, tap 16 the centre) and halfband (/ 2^17)
FIR_HALF = [-101, -161, 283, 603, -585, -1568, 1006, 3393, -1511, -6622, 2036, 12450, -2499, -25068,
            2818, 82492, 128212]
HALFBAND_HALF = [94, 0, -393, 0, 1123, 0, -2624, 0, 5558, 0, -12047, 0, 41067, 65536]


def symmetric(half):
    taps = np.array(half + half[-2::-1], dtype=float)
    return taps / taps.sum()


def prefilter_response(t):
    t = np.asarray(t, dtype=float)
    sinc = np.sinc(2.0 * PREFILTER_CUTOFF * t)
    window = 0.42 + 0.5 * np.cos(np.pi * t / PREFILTER_SPAN) + 0.08 * np.cos(2.0 * np.pi * t / PREFILTER_SPAN)
    return np.where(np.abs(t) < PREFILTER_SPAN, 2.0 * PREFILTER_CUTOFF * sinc * window, 0.0)


def chip_pulse(t):
    """One rectangular chip through the stand-in for the downconverter, unit gain at DC."""
    offsets = (np.arange(32) + 0.5) / 32.0 - 0.5
    fine = np.arange(-PREFILTER_SPAN * 256, PREFILTER_SPAN * 256 + 1) / 256.0
    area = prefilter_response(fine).sum() / 256.0
    return prefilter_response(np.subtract.outer(t, offsets)).mean(axis=-1) / area


def stimulus(rng, symbols, n_cycles, index, esn0_db, freq=0.0021, ramp=0.0, phase0=0.37):
    """On-time chips (the front end's output at the chip centres) of a PM burst, and its bits."""
    chips_per_symbol = 2 * n_cycles
    bits = rng.choice([-1.0, 1.0], symbols)
    chips = np.repeat(bits, chips_per_symbol) * np.tile([1.0, -1.0], symbols * n_cycles)
    upsampled = np.zeros(4 * len(chips))
    upsampled[::4] = chips
    arm = np.convolve(upsampled, chip_pulse(np.arange(-4 * (PREFILTER_SPAN + 1), 4 * (PREFILTER_SPAN + 1) + 1) / 4.0),
                      mode="same")

    # White noise at 4 samples per chip: N0 = sigma^2 / 2, Es/N0 = 4N A^2 / sigma^2 at A = 1
    sigma = math.sqrt(2.0 * chips_per_symbol / 10.0 ** (esn0_db / 10.0))
    noise = rng.normal(0.0, sigma, len(arm)) + 1j * rng.normal(0.0, sigma, len(arm))
    t = np.arange(len(arm)) / 4.0 / chips_per_symbol
    carrier = phase0 + freq * t + 0.5 * ramp * t * t
    received = (math.cos(index) + 1j * math.sin(index) * arm) * np.exp(2j * np.pi * carrier) + noise

    # FIR, then the halfband; both are symmetric, so "same" keeps chip k on input sample 4k
    filtered = np.convolve(received, symmetric(FIR_HALF), mode="same")
    filtered = np.convolve(filtered, symmetric(HALFBAND_HALF), mode="same")
    return filtered[::4].reshape(symbols, chips_per_symbol), carrier[::4].reshape(symbols, chips_per_symbol), bits


def design(bn):
    """Third-order gains (radians per radian) corrected until the delayed loop has bandwidth bn."""
    wn = bn / 0.7845
    for _ in range(4):
        gains = [2.4 * wn, 1.1 * wn * wn, wn ** 3]
        wn *= bn / impulse_bandwidth(spec_step, gains)
    return [2.4 * wn, 1.1 * wn * wn, wn ** 3]


def gain_word(value):
    """mant x 2^-shift as the harness loads it."""
    if value > 65535.0:
        raise ValueError(f"gain {value} does not fit")
    shift = 0
    while value * 2.0 ** (shift + 1) < 65535.0 and shift < 62:
        shift += 1
    return int(value * 2.0 ** shift), shift


def residual_loop(chips, gains, n_cycles, index):
    """Carrier phase in cycles of every chip as the NCO steps it, and the loop's own phase error."""
    symbols, chips_per_symbol = chips.shape
    amplitude = chips_per_symbol * math.cos(index)
    g1, g2, g3 = (g / (2.0 * math.pi) for g in gains)
    theta = 0.37
    freq = 0.0021 / chips_per_symbol
    rate = 0.0
    detector = [0.0] * LOOP_DELAY
    steps = np.arange(chips_per_symbol)
    phase = np.empty((symbols, chips_per_symbol))
    for k in range(symbols):
        if k > 0:
            delayed = detector[k % LOOP_DELAY] if k >= LOOP_DELAY else 0.0
            per_symbol = chips_per_symbol * freq
            theta = theta + per_symbol + g1 * delayed
            freq = freq + (rate + g2 * delayed) / chips_per_symbol
            rate = rate + g3 * delayed
        phase[k] = theta + freq * steps
        total = np.sum(chips[k] * np.exp(-2j * np.pi * phase[k]))
        detector[k % LOOP_DELAY] = total.imag / amplitude
    return phase


def main():
    passed = failed = 0

    def check(ok, text):
        nonlocal passed, failed
        print(("pass: " if ok else "FAIL: ") + text)
        if ok:
            passed += 1
        else:
            failed += 1

    bn, esn0_db, index, n_cycles = 0.001, 0.0, 1.0, 8
    esn0 = 10.0 ** (esn0_db / 10.0)
    predicted = math.sqrt(bn / (math.cos(index) ** 2 * esn0))
    check(abs(predicted - 0.059) < 0.0005,
          f"prediction sqrt(Bn T / (cos^2(m) Es/N0)) at Bn T {bn}, m {index}, 0 dB: {predicted:.4f} rad")

    # Gains as the harness loads them: detector gain |a| = 2N cos(m) A / 2^s per radian on the
    # rails (s = 4 at N = 8), k2 and k3 over 2N because F is in cycles per chip
    gains = design(bn)
    corrected = impulse_bandwidth(spec_step, gains)
    check(abs(corrected / bn - 1.0) < 0.001, f"corrected third-order gains give Bn {corrected:.6f}")
    kd = 2 * n_cycles * math.cos(index) * RAIL_AMPLITUDE / 2 ** 4
    loaded = []
    for gain, per_chip in zip(gains, (1, 2 * n_cycles, 2 * n_cycles)):
        mant, shift = gain_word(gain * 2.0 ** 32 / (2.0 * math.pi * kd * per_chip))
        loaded.append(mant * 2.0 ** -shift * 2.0 * math.pi * kd * per_chip / 2.0 ** 32)
    quantized = impulse_bandwidth(spec_step, loaded)
    check(abs(quantized / bn - 1.0) < 0.005,
          f"loaded gain words (Kd {kd:.0f} per radian) give Bn {quantized:.6f}")

    # Jitter of the residual-carrier loop on the harness's stimulus
    rng = np.random.default_rng(41)
    chips, carrier, _ = stimulus(rng, 100000, n_cycles, index, esn0_db)
    phase = residual_loop(chips, gains, n_cycles, index)
    error = (phase - carrier)[6000:]
    error = 2.0 * math.pi * (error - np.round(error))
    measured = float(np.sqrt(np.mean(error ** 2)))
    check(abs(measured / predicted - 1.0) <= 0.20,
          f"residual-carrier loop over 94,000 symbols, N {n_cycles}: RMS phase error {measured:.4f} rad, "
          f"ratio {measured / predicted:.3f} (within 20%)")

    # Doppler ramp of 1e-7 cycles per symbol squared over 1e5 symbols, no cycle slip
    chips, carrier, _ = stimulus(rng, 100000, n_cycles, index, esn0_db, ramp=1e-7)
    phase = residual_loop(chips, gains, n_cycles, index)
    drift = 2.0 * math.pi * float(np.max(np.abs((phase - carrier)[2000:] - (phase - carrier)[2000, 0])))
    check(drift < math.pi,
          f"ramp 1e-7 cycles/symbol^2 over 1e5 symbols: largest excursion {drift:.3f} rad, a slip needs {math.pi:.3f}")

    # Data arm with the carrier known: Es_f/N0 = (8 / pi^2) sin^2(m) Es/N0
    snr_esn0_db, snr_index = 3.0, 1.2
    chips, carrier, bits = stimulus(rng, 40000, n_cycles, snr_index, snr_esn0_db)
    derotated = chips * np.exp(-2j * np.pi * carrier)
    data = -1j * np.sum(derotated * np.tile([1.0, -1.0], n_cycles), axis=1)
    aided = data * bits
    mean = float(np.mean(aided.real))
    noise = float(np.mean(np.abs(aided - mean) ** 2))
    measured_db = 10.0 * math.log10(mean * mean / noise)
    expected_db = snr_esn0_db + 10.0 * math.log10(8.0 / math.pi ** 2 * math.sin(snr_index) ** 2)
    check(abs(measured_db - expected_db) < 0.2,
          f"data arm at Es/N0 {snr_esn0_db} dB, m {snr_index}: {measured_db:.2f} dB against Es_f/N0 "
          f"{expected_db:.2f} dB (within 0.2 dB)")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
