#!/usr/bin/env python3
"""Combiner phase loop: prediction of theta's RMS error and a Monte Carlo check of it.

A sub-block's mean r0 of Ks pairs has a signal part sqrt(Sa Sb) and a noise power of
(Sa Nb + Sb Na + Na Nb) / Ks, so its SNR is s = Ks / (1/ra + 1/rb + 1/(ra rb)) with ra and rb
the branches' SNR per pair; the block's SNR is Kb s. Written as r0(i) = 1 + n(i) with
E|n|^2 = 1/s, sub-block i has the phase noise Im n(i), of variance 1 / (2 s) rad^2, and each
cross product r0(l) conj(r0(l-1)) adds q(l) = Im(n(l) conj(n(l-1))), of variance 1 / (2 s^2).
The back end measures the phase p of a block at its centre, by the coherent sum derotated by
the trend it tracks through the block plus the mean of that trend, and the trend f from the
last running cross sum. To first order in each noise term, with K = Kb:

    p = sum of Im n(i) / K        (the trend's noise cancels)
    f = (Im n(K-1) - Im n(0) + sum of q(l)) / (K - 1)

so p has the noise of the whole block, 1 / (2 K s) rad^2. The loop, as the back end page gives
it, per block with signal, theta at the block's centre for p and at block ends for the errors,
F in cycles per block:

    ep = -p, ef = -f
    theta += kp ep,  F += ki ep + fk Kb ef,  and theta then runs on at F for the next block

where the steps land a given share of a block (lag) after the block's end, at most 221 clocks.

The prediction is the sum, over every noise term, of its variance times the squared response
of theta to it. It is a linear prediction of the loop from the cross-correlation's SNR, and it
holds where a sub-block's SNR is about 10 or more and at least about Kb / 2. theta's errors are
taken at block ends.

Without arguments the script checks itself against a Monte Carlo of the page's detector and
loop on synthetic sub-block sums. With --measured FILE it checks a run's theta errors against
the prediction (within 20%), for the combiner's loop jitter target.
"""

import argparse
import math
import sys

import numpy as np

LIMIT = 0.20


def sub_snr(ks, snr_a, snr_b):
    """SNR of one sub-block's mean r0, from the branches' SNR per pair (linear)."""
    return 2 ** ks / (1.0 / snr_a + 1.0 / snr_b + 1.0 / (snr_a * snr_b))


def weights(kb):
    """Coefficients in p and in f of each sub-block's phase noise Im n(i) and of each cross
    product's noise q(l), l = 1 .. Kb - 1."""
    count = 2 ** kb
    c = np.full(count, 1.0 / count)
    if count == 1:
        return c, np.array([0.0]), np.zeros(0), np.zeros(0)
    g = np.zeros(count)
    g[0] = -1.0 / (count - 1)
    g[-1] = 1.0 / (count - 1)
    return c, g, np.zeros(count - 1), np.full(count - 1, 1.0 / (count - 1))


class Loop:
    """The loop's state through one block, as the back end page gives it. A block's steps land
    lag blocks after its end, inside the next block: theta jumps by kp ep there and F, in
    cycles per block, changes by ki ep + fk Kb ef. theta runs on at F in between."""

    def __init__(self, kb, kp, ki, fk, lag=0.0):
        self.kb, self.kp, self.ki, self.fk, self.lag = kb, kp, ki, fk, lag
        self.theta = 0.0   # at the block's start
        self.freq_old = 0.0
        self.freq = 0.0
        self.jump = 0.0

    def estimate(self, x):
        """theta at x blocks into the current block."""
        if x < self.lag:
            return self.theta + self.freq_old * x
        return self.theta + self.freq_old * self.lag + self.jump + self.freq * (x - self.lag)

    def seen(self):
        """ep and ef of the noiseless detector for a B whose true phase stays at zero: the
        estimate's phase at the block's centre and its trend per sub-block, negated."""
        count = 2 ** self.kb
        trend = (self.freq_old * self.lag + self.freq * (1.0 - self.lag)) / count
        return -self.estimate(0.5), -trend

    def finish(self, ep, ef, signal=True):
        """End of the block: theta at its end, and the steps that land in the next."""
        end = self.estimate(1.0)
        self.theta = end
        self.freq_old = self.freq
        if signal:
            self.jump = self.kp * ep
            self.freq = self.freq + self.ki * ep + self.fk * (2 ** self.kb) * ef
        else:
            self.jump = 0.0
        return end


def response(kb, kp, ki, fk, which, lag=0.0, count=100000):
    """theta at block ends after a unit of phase noise (which = 0) or trend noise (1) in block 0.
    The detector reads p = theta's estimate + noise, so ep = -p, and likewise ef = -f."""
    loop = Loop(kb, kp, ki, fk, lag)
    out = np.zeros(count)
    for k in range(count):
        ep, ef = loop.seen()
        if k == 0:
            if which == 0:
                ep -= 1.0
            else:
                ef -= 1.0
        out[k] = loop.finish(ep, ef)
        if k > 2000 and abs(out[k]) < 1e-18 and abs(loop.freq) < 1e-18:
            return out[:k + 1]
    return out


def responses(kb, kp, ki, fk, lag=0.0):
    """theta's responses to a unit of p noise and of f noise, padded to one length."""
    hp = response(kb, kp, ki, fk, 0, lag)
    hf = response(kb, kp, ki, fk, 1, lag)
    size = max(len(hp), len(hf))
    return np.pad(hp, (0, size - len(hp))), np.pad(hf, (0, size - len(hf)))


def noise_gain(kb, kp, ki, fk, snr=float("inf"), lag=0.0):
    """theta's error variance per unit of one sub-block's phase noise variance 1 / (2 s)."""
    hp, hf = responses(kb, kp, ki, fk, lag)
    c, g, cq, gq = weights(kb)
    linear = sum(np.sum((ci * hp + gi * hf) ** 2) for ci, gi in zip(c, g))
    product = sum(np.sum((ci * hp + gi * hf) ** 2) for ci, gi in zip(cq, gq))
    return float(linear + product / snr)


def stable(kb, kp, ki, fk, lag=0.0):
    """The noiseless loop's response to an impulse dies away."""
    h = response(kb, kp, ki, fk, 0, lag, count=20000)
    return len(h) < 20000 or float(np.max(np.abs(h[-1000:]))) < 1e-9


def predict_rms(ks, kb, snr_a, snr_b, kp, ki, fk, lag=0.0):
    """Predicted RMS error of theta at block ends, in cycles."""
    snr = sub_snr(ks, snr_a, snr_b)
    variance = 1.0 / (2.0 * snr) / (2.0 * math.pi) ** 2
    return math.sqrt(variance * noise_gain(kb, kp, ki, fk, snr, lag))


def monte_carlo(ks, kb, snr_a, snr_b, kp, ki, fk, blocks, seed, settle=300, fringe=0.0,
                lock_mag=512, lag=0.0):
    """The page's detector and loop on synthetic sub-block means r0, unit signal per branch.

    fringe is a residual rate of B in cycles per sub-block. theta runs on at the loop's rate
    within the block, and each block's steps land lag blocks after its end. Only blocks that
    carry signal (256 nc >= lock_mag nref) update the loop. Returns theta's error at each
    block end after the settling blocks (cycles) and the share of blocks without signal.
    """
    rng = np.random.default_rng(seed)
    count = 2 ** kb
    na = 1.0 / snr_a
    nb = 1.0 / snr_b
    sigma = math.sqrt((na + nb + na * nb) / 2 ** ks / 2.0)
    nref = (1.0 + na) * (1.0 + nb) / 2 ** ks
    loop = Loop(kb, kp, ki, fk, lag)
    errors = []
    quiet = 0
    for block in range(blocks):
        # Residual of B at each sub-block's centre
        truth = fringe * (block * count + np.arange(count) + 0.5)
        estimate = np.array([loop.estimate((i + 0.5) / count) for i in range(count)])
        r0 = np.exp(-2j * math.pi * (truth - estimate))
        r0 += sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))

        # X, delta, phi (unwrapped), C, p and f as the page gives them
        phi = 0.0
        phi_sum = 0.0
        delta = 0.0
        x = 0j
        c = r0[0]
        for k in range(1, count):
            x += r0[k] * np.conj(r0[k - 1])
            delta = math.atan2(x.imag, x.real) / (2.0 * math.pi)
            phi += delta
            phi_sum += phi
            c += r0[k] * np.exp(-2j * math.pi * phi)
        p = (math.atan2(c.imag, c.real) / (2.0 * math.pi) + phi_sum / count + 0.5) % 1.0 - 0.5
        f = delta if count > 1 else 0.0
        nc = float(np.mean(np.abs(r0) ** 2))
        signal = 256.0 * nc >= lock_mag * nref
        quiet += 0 if signal else 1
        end = loop.finish(-p, -f, signal)
        if block >= settle:
            errors.append((fringe * (block + 1) * count - end + 0.5) % 1.0 - 0.5)
    return np.array(errors), quiet / blocks


def gains_for(bn, kb, fk=0.0):
    """Second-order phase gains for a noise bandwidth bn per block, damping 0.707."""
    zeta = 0.7071
    wn = 8.0 * zeta * bn / (4.0 * zeta * zeta + 1.0)
    return 2.0 * zeta * wn, wn * wn, fk


def read_measured(path):
    """A run's header (# key value ...) and its theta errors in cycles, one per line."""
    keys = {}
    values = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line:
                continue
            if line.startswith("#"):
                words = line[1:].split()
                keys.update({key: float(value) for key, value in zip(words[::2], words[1::2])})
            else:
                values.append(float(line.split()[0]))
    return keys, np.array(values)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--measured", help="theta errors (cycles) at block ends of a run, with "
                        "ks kb snr_a snr_b kp ki fk in its header")
    parser.add_argument("--predict", action="store_true", help="print the prediction for the arguments below")
    parser.add_argument("--ks", type=int, default=8, help="ks_log2")
    parser.add_argument("--kb", type=int, default=4, help="kb_log2")
    parser.add_argument("--snr-a", type=float, default=0.25, help="branch A SNR per pair, linear")
    parser.add_argument("--snr-b", type=float, default=0.25, help="branch B SNR per pair, linear")
    parser.add_argument("--kp", type=float, default=0.05)
    parser.add_argument("--ki", type=float, default=0.0013)
    parser.add_argument("--fk", type=float, default=0.0)
    parser.add_argument("--lag", type=float, default=0.0,
                        help="blocks from a block's end to its loop update, under one")
    args = parser.parse_args()

    passed = failed = 0

    def check(ok, text):
        nonlocal passed, failed
        print(("PASS " if ok else "FAIL ") + text)
        if ok:
            passed += 1
        else:
            failed += 1

    if args.measured:
        keys, errors = read_measured(args.measured)
        needed = ("ks", "kb", "snr_a", "snr_b", "kp", "ki", "fk")
        missing = [key for key in needed if key not in keys]
        if missing or len(errors) < 100:
            print(f"{args.measured}: missing {', '.join(missing) or 'nothing'}, {len(errors)} errors")
            print("0 passed, 1 failed")
            return 1
        predicted = predict_rms(int(keys["ks"]), int(keys["kb"]), keys["snr_a"], keys["snr_b"],
                                keys["kp"], keys["ki"], keys["fk"], keys.get("lag", 0.0))
        measured = float(np.sqrt(np.mean(errors ** 2)))
        check(abs(measured / predicted - 1.0) <= LIMIT,
              f"{args.measured}: RMS theta error {measured:.5f} cycles over {len(errors)} blocks, "
              f"prediction {predicted:.5f}, ratio {measured / predicted:.3f} (within 20%)")
        print(f"{passed} passed, {failed} failed")
        return 1 if failed else 0

    if args.predict:
        print(f"sub-block SNR {sub_snr(args.ks, args.snr_a, args.snr_b):.2f}, noise gain "
              f"{noise_gain(args.kb, args.kp, args.ki, args.fk, lag=args.lag):.5f}, stable "
              f"{stable(args.kb, args.kp, args.ki, args.fk, args.lag)}, RMS theta error "
              f"{predict_rms(args.ks, args.kb, args.snr_a, args.snr_b, args.kp, args.ki, args.fk, args.lag):.5f} cycles")
        return 0

    # Phase detector weights: p has the variance of the whole block
    for kb in (0, 1, 4, 8):
        c, g, _, _ = weights(kb)
        check(abs(float(np.sum(c ** 2)) * 2 ** kb - 1.0) < 1e-12 and abs(float(np.sum(c)) - 1.0) < 1e-12,
              f"Kb = {2 ** kb}: p's weights sum to 1 with squares summing to 1 / Kb")

    # Detector alone against the first-order forms, at a high and a moderate sub-block SNR
    rng = np.random.default_rng(7)
    for snr, kb in ((1000.0, 4), (10.0, 4), (40.0, 6)):
        count = 2 ** kb
        ps = []
        fs = []
        sigma = math.sqrt(0.5 / snr)
        for _ in range(4000):
            r0 = 1.0 + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
            phi = 0.0
            phi_sum = 0.0
            x = 0j
            c = r0[0]
            for k in range(1, count):
                x += r0[k] * np.conj(r0[k - 1])
                phi += math.atan2(x.imag, x.real)
                phi_sum += phi
                c += r0[k] * np.exp(-1j * phi)
            ps.append(math.atan2(c.imag, c.real) + phi_sum / count)
            fs.append(math.atan2(x.imag, x.real))
        c, g, cq, gq = weights(kb)
        var_p = (np.sum(c ** 2) + np.sum(cq ** 2) / snr) / (2.0 * snr)
        var_f = (np.sum(g ** 2) + np.sum(gq ** 2) / snr) / (2.0 * snr)
        ratio_p = float(np.var(ps)) / var_p
        ratio_f = float(np.var(fs)) / var_f
        check(abs(ratio_p - 1.0) < 0.1 and abs(ratio_f - 1.0) < 0.1,
              f"detector at sub-block SNR {snr}, Kb {count}: variance of p {ratio_p:.3f} and of f "
              f"{ratio_f:.3f} times the first-order forms")

    # A first-order loop (ki = fk = 0) has the noise gain kp / (2 - kp)
    for kp in (0.05, 0.3):
        gain = noise_gain(0, kp, 0.0, 0.0)
        exact = kp / (2.0 - kp)
        check(abs(gain / exact - 1.0) < 1e-6,
              f"first-order loop kp {kp}: noise gain {gain:.6f}, closed form {exact:.6f}")

    # Monte Carlo of the page's detector and loop against the prediction. Es/N0 -3 dB per
    # branch at 2 pairs per symbol is an SNR of 0.25 per pair; 6 dB apart gives 0.25 and 0.0625.
    points = [
        ("equal branches, Kb 16, Bn 0.02", 8, 4, 0.25, 0.25, 0.02, 0.0, 0.0, 0.0, 11),
        ("branches 6 dB apart, Kb 16, Bn 0.05", 10, 4, 0.25, 0.0625, 0.05, 0.0, 0.0, 0.0, 12),
        ("equal branches, Kb 1, Bn 0.01", 10, 0, 0.25, 0.25, 0.01, 0.0, 0.0, 0.0, 13),
        ("equal branches, Kb 16, Bn 0.01, frequency detector 0.005, residual fringe", 8, 4, 0.25,
         0.25, 0.01, 0.005, 2e-5, 0.0, 14),
        ("equal branches, Kb 2, Bn 0.1, frequency detector 0.05, update 0.2 blocks late", 8, 1,
         0.25, 0.25, 0.1, 0.05, 0.0, 0.2, 15),
    ]
    for name, ks, kb, snr_a, snr_b, bn, fk, fringe, lag, seed in points:
        kp, ki, fk = gains_for(bn, kb, fk)
        check(stable(kb, kp, ki, fk, lag), f"{name}: kp {kp:.5f} ki {ki:.6f} fk {fk} give a stable loop")
        predicted = predict_rms(ks, kb, snr_a, snr_b, kp, ki, fk, lag)
        errors, quiet = monte_carlo(ks, kb, snr_a, snr_b, kp, ki, fk, 12000, seed, fringe=fringe,
                                    lag=lag)
        measured = float(np.sqrt(np.mean(errors ** 2)))
        check(abs(measured / predicted - 1.0) <= LIMIT,
              f"{name}: sub-block SNR {sub_snr(ks, snr_a, snr_b):.1f}, Monte Carlo RMS "
              f"{measured:.5f} cycles, prediction {predicted:.5f}, ratio {measured / predicted:.3f}, "
              f"{100.0 * quiet:.2f}% blocks without signal")
        check(abs(float(np.mean(errors))) < 0.2 * predicted,
              f"{name}: mean theta error {float(np.mean(errors)):.6f} cycles under a fifth of the RMS")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
