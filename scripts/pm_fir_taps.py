#!/usr/bin/env python3
"""Compensation FIR taps for residual-carrier PM bursts.

The FIR runs at 4 samples per chip. It must pass the residual carrier at DC
and the subcarrier's fundamental (half the chip rate, with the data's
sidebands) and reject the third and higher harmonics, so it is a weighted
least-squares lowpass with its passband to 0.75 and its stopband from 1.25
of the chip rate. With --cic-ratio above 1 the passband also undoes the CIC
droop. The script prints the 17 half taps (value / 2^16, tap i and 32 - i,
tap 16 the centre) and the response at the frequencies that matter.
"""

import argparse
import sys

import numpy as np

HALF_TAPS = 17
SPAN = 2 * HALF_TAPS - 1
TAP_BITS = 18
SAMPLES_PER_CHIP = 4.0


def cic_response(freq, ratio):
    """CIC gain (normalized to 1 at DC) at freq in cycles per FIR sample."""
    if ratio == 1:
        return np.ones_like(freq)
    x = np.pi * freq / ratio
    num = np.sin(ratio * x)
    den = ratio * np.sin(x)
    out = np.ones_like(freq)
    nz = np.abs(den) > 1e-12
    out[nz] = num[nz] / den[nz]
    return np.abs(out) ** 5


def basis(freq):
    """Columns: cos terms of the half taps, centre last, at freq in cycles per sample."""
    cols = []
    for i in range(HALF_TAPS - 1):
        cols.append(2.0 * np.cos(2.0 * np.pi * freq * (HALF_TAPS - 1 - i)))
    cols.append(np.ones_like(freq))
    return np.stack(cols, axis=1)


def design(dc_gain, cic_ratio, pass_edge, stop_edge, stop_weight):
    fs = SAMPLES_PER_CHIP
    f_pass = np.linspace(0.0, pass_edge / fs, 400)
    f_stop = np.linspace(stop_edge / fs, 0.5, 400)
    target = dc_gain / cic_response(f_pass, cic_ratio)
    a = np.vstack([basis(f_pass), stop_weight * basis(f_stop)])
    b = np.concatenate([target, np.zeros_like(f_stop)])
    half, *_ = np.linalg.lstsq(a, b, rcond=None)

    # Quantize, then put the rounding of the DC gain into the centre tap
    q = np.round(half * 2**16).astype(int)
    total = 2 * q[:-1].sum() + q[-1]
    q[-1] += int(round(dc_gain * 2**16)) - total
    limit = 2 ** (TAP_BITS - 1)
    if np.any(q >= limit) or np.any(q < -limit):
        sys.exit(f"taps overflow {TAP_BITS} bits: {q.tolist()}")
    return q


def response_db(q, freq_chips, cic_ratio, dc_gain):
    f = np.atleast_1d(np.asarray(freq_chips, dtype=float)) / SAMPLES_PER_CHIP
    h = basis(f) @ (q / 2**16)
    h = np.abs(h) * cic_response(f, cic_ratio)
    return 20.0 * np.log10(np.maximum(h, 1e-12) / dc_gain)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--dc-gain", type=float, default=4.0)
    parser.add_argument("--cic-ratio", type=int, default=1)
    parser.add_argument("--pass-edge", type=float, default=0.75, help="in chip rates")
    parser.add_argument("--stop-edge", type=float, default=1.25, help="in chip rates")
    parser.add_argument("--stop-weight", type=float, default=4.0)
    parser.add_argument("--rst", action="store_true", help="print the taps as list-table rows")
    args = parser.parse_args()

    q = design(args.dc_gain, args.cic_ratio, args.pass_edge, args.stop_edge, args.stop_weight)

    if args.rst:
        for i, value in enumerate(q):
            print(f"   * - {i}\n     - {value}")
        return

    print("half taps (value / 2^16):", " ".join(str(v) for v in q))
    print(f"sum of 33 taps: {2 * q[:-1].sum() + q[-1]} (DC gain {args.dc_gain})")

    # Response with the CIC, relative to DC, in chip-rate units
    points = [
        ("carrier, DC", 0.0),
        ("fundamental", 0.5),
        ("passband edge", args.pass_edge),
        ("stopband edge", args.stop_edge),
        ("third harmonic", 1.5),
        ("Nyquist", 2.0),
    ]
    for name, f in points:
        print(f"{name:16s} {f:5.2f} x chip rate  {response_db(q, f, args.cic_ratio, args.dc_gain)[0]:8.2f} dB")
    grid = np.linspace(0.0, args.pass_edge, 200)
    ripple = response_db(q, grid, args.cic_ratio, args.dc_gain)
    print(f"passband ripple {ripple.min():.3f} to {ripple.max():.3f} dB")
    grid = np.linspace(args.stop_edge, 2.0, 200)
    print(f"stopband peak {response_db(q, grid, args.cic_ratio, args.dc_gain).max():.2f} dB")

    # Noise bandwidth against the FIR rate, for the AGC target and the output level
    power = (2 * (q[:-1] / 2**16) ** 2).sum() + (q[-1] / 2**16) ** 2
    print(f"noise power gain {power:.4f} (sum of squared taps)")

    # Fundamental's share of a square wave's power, and the loss against a matched filter
    share = 8.0 / np.pi**2
    print(f"fundamental share of the data arm 8/pi^2 = {share:.4f} ({-10 * np.log10(share):.2f} dB)")


if __name__ == "__main__":
    main()
