#!/usr/bin/env python3
"""Acquisition detector of the model against noncentral chi-square theory.

The model program runs the model's segment-sum and FFT search (bdg_acq_model) on preamble
symbols with AWGN at one sample per hypothesis step and ideal pulses, and writes the peak, the
noise sum and the cell count of every trial. Here we compare them with the statistics of the
cells: noise cells are exponential with mean 2 P sigma^2, and the cells at the true timing are
noncentral chi-square with two degrees of freedom and the noncentrality of the coherent sum.

Es/N0 is symbol energy over N0 at the front end's input. Unit symbols with sigma^2 = 1 / (2 Es/N0)
per rail on independent symbol-spaced samples are what the matched filter delivers at that
Es/N0, and the first checks show it for the front end's own filters.
"""

import math
import sys

import numpy as np
from scipy import stats

import model_build

P, L, N, W, BINS = 1024, 16, 128, 32, 48
TARGET_BINS = 63
ROLLOFF = 0.35
HALFBAND = (94, -393, 1123, -2624, 5558, -12047, 41067)


def load(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if not line.startswith("#"):
                rows.append([float(word) for word in line.split()])
    return np.array(rows)


def rrc(t, beta=ROLLOFF):
    """Root-raised-cosine pulse, t in symbols, unit energy."""
    t = np.atleast_1d(np.asarray(t, dtype=float))
    out = np.empty_like(t)
    for index, x in enumerate(t):
        if abs(x) < 1e-9:
            out[index] = 1.0 - beta + 4.0 * beta / math.pi
        elif abs(abs(x) - 1.0 / (4.0 * beta)) < 1e-9:
            angle = math.pi / (4.0 * beta)
            out[index] = beta / math.sqrt(2.0) * ((1.0 + 2.0 / math.pi) * math.sin(angle) +
                                                  (1.0 - 2.0 / math.pi) * math.cos(angle))
        else:
            out[index] = ((math.sin(math.pi * x * (1.0 - beta)) +
                           4.0 * beta * x * math.cos(math.pi * x * (1.0 + beta))) /
                          (math.pi * x * (1.0 - (4.0 * beta * x) ** 2)))
    return out


def front_end_mapping():
    """Matched FIR (33 taps at 4 samples per symbol, 2^-16 steps) and the halfband against
    a root-raised-cosine input: SNR at a symbol instant over Es/N0, the output noise
    correlation at half a symbol and at one symbol, the summed ISI magnitude at the symbol
    instants, and the loss of the symbol instant with a carrier at the bin limit."""
    fir = rrc((np.arange(33) - 16) / 4.0)
    fir = np.round(fir / fir.sum() * 65536.0) / 65536.0
    halfband = np.zeros(27)
    for index, tap in enumerate(HALFBAND):
        halfband[2 * index] = halfband[26 - 2 * index] = tap / 131072.0
    halfband[13] = 0.5
    response = np.convolve(halfband, fir)
    pulse = rrc(np.arange(-32, 33) / 4.0)
    energy = float(np.sum(pulse ** 2))
    peak = float(np.convolve(response, pulse)[29 + 32])
    noise = float(np.sum(response ** 2))
    gain = peak ** 2 / noise / energy
    half = float(np.sum(response[:-2] * response[2:]) / noise)
    whole = float(np.sum(response[:-4] * response[4:]) / noise)
    combined = np.convolve(response, pulse) / peak
    instants = np.delete(combined[(29 + 32) % 4::4], (29 + 32) // 4)
    isi = float(np.sum(np.abs(instants)))

    # Carrier ahead of the filters, seen at the symbol instant with the carrier removed
    offset = TARGET_BINS / (N * L)
    rotated = np.convolve(response, pulse * np.exp(2j * math.pi * offset * np.arange(-32, 33) / 4.0))
    carrier = abs(rotated[29 + 32]) / peak
    return 10.0 * math.log10(gain), half, whole, isi, 20.0 * math.log10(carrier)


def noncentrality(freq, sigma2):
    """Noncentrality of every FFT bin at the true timing, for unit symbols."""
    segments = P // L
    n = np.arange(P)
    phasor = np.exp(2j * math.pi * freq * n)
    sums = phasor.reshape(segments, L).sum(axis=1)
    cells = np.fft.fft(sums, N)
    return np.abs(cells) ** 2 / (P * sigma2)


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
    gain_db, half, whole, isi, carrier_db = front_end_mapping()
    result.check(abs(gain_db) < 0.05,
                 f"front end: symbol-instant SNR is Es/N0 {gain_db:+.3f} dB (within 0.05 dB)")
    result.check(abs(whole) < 0.01,
                 f"front end: noise correlation {whole:.4f} at one symbol (under 0.01), {half:.3f} at half")
    result.check(isi < 0.03, f"front end: summed ISI {isi:.4f} of a symbol (under 0.03)")
    result.check(carrier_db > -0.1,
                 f"front end: symbol instant {carrier_db:+.3f} dB at {TARGET_BINS} bins (within 0.1 dB)")
    try:
        low = load(model_build.run("acq", "acq_low.txt", "+seed=21", "+trials=400", "+esn0=-18.5"))
        target = load(model_build.run("acq", "acq_target.txt", "+seed=22", "+trials=200", "+esn0=-10"))
    except RuntimeError as error:
        print(f"model program: {error}")
        print("0 passed, 1 failed")
        return 1

    cells = 2 * W * (2 * BINS + 1)
    # Threshold on peak / (P sigma^2) for a false alarm rate of at most 1% per window, even
    # if every searched cell were independent
    t_chi = 2.0 * math.log(cells / 0.01)

    for name, data in (("-18.5 dB", low), ("-10 dB", target)):
        noise = data[data[:, 0] == 1]
        sigma2 = data[0, 8]
        scale = P * sigma2
        mean_cell = noise[:, 6] / (noise[:, 7] - 5)
        ratio = float(np.mean(mean_cell) / (2 * scale))
        result.check(abs(ratio - 1.0) < 0.02,
                     f"{name}: noise cell mean is {ratio:.4f} of 2 P sigma^2 (within 2%)")
        result.check(int(noise[0, 7]) == cells, f"{name}: {int(noise[0, 7])} searched cells, {cells} expected")

    # Detection probability at the threshold against the noncentral chi-square
    signal = low[low[:, 0] == 0]
    noise = low[low[:, 0] == 1]
    sigma2 = low[0, 8]
    scale = P * sigma2
    predicted = []
    for row in signal:
        lam = noncentrality(row[3], sigma2)
        miss = np.prod(stats.ncx2.cdf(t_chi, 2, np.maximum(lam, 1e-9)))
        predicted.append(1.0 - miss)
    predicted = float(np.mean(predicted))
    located = np.abs(signal[:, 2] - signal[:, 1]) <= 1
    measured = float(np.mean((signal[:, 5] / scale > t_chi) & located))
    sigma = math.sqrt(max(predicted * (1 - predicted), 0.01) / len(signal))
    result.check(abs(measured - predicted) <= max(3.5 * sigma, 0.03),
                 f"-18.5 dB: detection {measured:.3f}, noncentral chi-square {predicted:.3f} "
                 f"(tolerance {max(3.5 * sigma, 0.03):.3f}, {len(signal)} trials)")
    false_alarm = float(np.mean(noise[:, 5] / scale > t_chi))
    bound = 1.0 - (1.0 - math.exp(-t_chi / 2)) ** cells
    result.check(false_alarm <= bound + 3.5 * math.sqrt(bound * (1 - bound) / len(noise)),
                 f"-18.5 dB: false alarms {false_alarm:.4f} at the threshold, bound {bound:.4f}")

    # Targets of the requirements at -10 dB, with the CFAR threshold set for a design false
    # alarm rate of 0.1% per window, so that 200 trials can show the 1% target
    signal = target[target[:, 0] == 0]
    noise = target[target[:, 0] == 1]
    alpha = math.log(cells / 0.001)
    detect_signal = signal[:, 5] * signal[:, 7] > alpha * signal[:, 6]
    detect_noise = noise[:, 5] * noise[:, 7] > alpha * noise[:, 6]
    located = np.abs(signal[:, 2] - signal[:, 1]) <= 1
    pd = float(np.mean(detect_signal & located))
    pfa = float(np.mean(detect_noise))
    bin_error = (signal[:, 4] - signal[:, 3]) * N * L
    rms = float(np.sqrt(np.mean(bin_error[detect_signal & located] ** 2)))
    result.check(pd >= 0.95, f"-10 dB: detection {pd:.3f} with alpha {alpha * 256:.0f}/256, target 0.95")
    result.check(pfa <= 0.01, f"-10 dB: false alarms {pfa:.3f} on noise-only windows, target 0.01")
    result.check(rms < 0.25, f"-10 dB: RMS frequency error {rms:.3f} bin, target 0.25")

    print(f"{result.passed} passed, {result.failed} failed")
    return 1 if result.failed else 0


if __name__ == "__main__":
    sys.exit(main())
