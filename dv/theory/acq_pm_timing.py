#!/usr/bin/env python3
"""PM chip timing of acquisition against the stimulus, in floating point.

We build PM preambles as the acquisition testbench does (band-limited chips at 4 samples per
chip, the front end's PM taps and halfband, 2 samples per chip out), correlate them with the
chip pattern at every half-chip hypothesis and apply the specification's pair selection and
arctangent. Through the fundamental alone the arctangent is exact, so what remains is the bias
of the data transitions and of the filter. It must stay inside the testbench's noiseless
tolerance at every sixteenth of a chip. The pair cell must also hold the same energy within
a small ripple at every offset, which is what the pair detector is for.
"""

import math
import sys

import numpy as np
from scipy.special import sici

PM_TAPS = (-101, -161, 283, 603, -585, -1568, 1006, 3393, -1511, -6622, 2036, 12450, -2499,
           -25068, 2818, 82492, 128212)
HALFBAND = (94, -393, 1123, -2624, 5558, -12047, 41067)
POLY, SEED = 0x00B400, 0x00ACE1
PREAMBLE = 256
# The noiseless timing tolerance of the PM sweep tests is 1 / 32 + 1 / (8 Nsc) samples, and
# the bias alone must stay under its second term
SPAN = 12


def response():
    half = np.array(PM_TAPS[:16], dtype=float)
    fir = np.concatenate([half, [PM_TAPS[16]], half[::-1]]) / 262144.0
    halfband = np.zeros(27)
    for index, tap in enumerate(HALFBAND):
        halfband[2 * index] = halfband[26 - 2 * index] = tap / 131072.0
    halfband[13] = 0.5
    return np.convolve(halfband, fir)


def preamble_bits(count):
    state, bits = SEED, []
    for _ in range(count):
        bits.append(state & 1)
        state = (state >> 1) ^ (POLY if state & 1 else 0)
    return np.array(bits)


def chip_pulse(t):
    """Rectangular chip centred on 0, band-limited to 2 cycles per chip."""
    return (sici(4 * math.pi * (t + 0.5))[0] - sici(4 * math.pi * (t - 0.5))[0]) / math.pi


def window(cycles, start, length):
    """Data arm at 2 samples per chip; chip 0 centred on sample start."""
    bits = preamble_bits(PREAMBLE)
    symbols = 1.0 - 2.0 * bits
    chips = np.repeat(symbols, 2 * cycles) * np.where(np.arange(2 * cycles * PREAMBLE) % 2, -1.0, 1.0)
    r = response()
    delay = (len(r) - 1) // 2
    inputs = 2 * length + len(r) - 1
    # Chip k is centred on input sample 4 k + 2 start + delay; every chip has the same fraction
    shift = 2.0 * start + delay
    base = int(math.floor(shift))
    fraction = shift - base
    impulses = np.zeros(inputs + 8 * SPAN)
    impulses[base + 4 * SPAN + 4 * np.arange(len(chips))] = chips
    offsets = np.arange(-4 * SPAN, 4 * SPAN + 1)
    kernel = chip_pulse((offsets - fraction) / 4.0)
    data = np.convolve(impulses, kernel)[8 * SPAN: 8 * SPAN + inputs]
    out = np.convolve(data, r)[len(r) - 1: len(r) - 1 + 2 * length: 2]
    return out, chips


def estimate(cycles, start):
    hyps = 64
    length = hyps + 2 * 2 * cycles * PREAMBLE + 64
    samples, chips = window(cycles, start, length)
    pattern_len = len(chips)
    cells = np.array([np.dot(chips, samples[h: h + 2 * pattern_len: 2]) for h in range(hyps)])
    magnitude = cells ** 2
    pairs = magnitude[:-1] + magnitude[1:]
    h0 = int(np.argmax(pairs))
    hc = h0 if magnitude[h0] >= magnitude[h0 + 1] else h0 + 1
    c0 = cells[hc]
    cm = cells[hc - 1] if hc > 0 else 0.0
    cp = cells[hc + 1] if hc < hyps - 1 else 0.0
    t = math.atan((cm - cp) * c0 / (2 * c0 * c0)) / math.pi
    return hc - 2 * t, pairs[h0]


def main():
    passed = failed = 0
    for cycles in (1, 4, 16):
        errors, energies = [], []
        for sixteenth in range(16):
            start = 20.0 + 2.0 * sixteenth / 16.0
            position, energy = estimate(cycles, start)
            errors.append(position - start)
            energies.append(energy)
        worst = float(np.max(np.abs(errors)))
        ripple = 10 * math.log10(max(energies) / min(energies))
        bound = 1.0 / (8 * cycles)
        ok = worst <= bound
        print(("pass: " if ok else "FAIL: ") +
              f"Nsc = {cycles}: worst timing bias {worst:.4f} samples over 16 offsets "
              f"(under 1 / (8 Nsc) = {bound:.4f})")
        passed += ok
        failed += not ok
        ok = ripple < 0.5
        print(("pass: " if ok else "FAIL: ") +
              f"Nsc = {cycles}: pair-cell energy ripple {ripple:.3f} dB over the offsets (under 0.5 dB)")
        passed += ok
        failed += not ok
        print("  errors: " + " ".join(f"{value:+.3f}" for value in errors))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
