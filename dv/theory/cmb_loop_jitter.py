#!/usr/bin/env python3
"""Combiner phase loop: prediction of theta's RMS error and a Monte Carlo check of it.

A sub-block's mean r0 of Ks pairs has a signal part sqrt(Sa Sb) and a noise power of
(Sa Nb + Sb Na + Na Nb) / Ks, so its SNR is s = Ks / (1/ra + 1/rb + 1/(ra rb)) with ra and rb
the branches' SNR per pair; the block's SNR is Kb s. Written as r0(i) = 1 + n(i) with
E|n|^2 = 1/s, sub-block i has the phase noise Im n(i), of variance 1 / (2 s) rad^2, and each
cross product r0(l) conj(r0(l-1)) adds q(l) = Im(n(l) conj(n(l-1))), of variance 1 / (2 s^2).
The back end measures the phase p of a block at its last sub-block, by the coherent sum
derotated by the trend it tracks through the block, and the trend f from the last running
cross sum. To first order in each noise term, with K = Kb:

    p = sum of c(i) Im n(i) + sum of (K - l) / K q(l),  c(0) = 2/K - 1,  c(i > 0) = 2/K
    f = (Im n(K-1) - Im n(0) + sum of q(l)) / (K - 1)

The linear terms of p alone have the variance of one sub-block, whatever Kb: moving the phase
to the block's end with a trend taken from the same block costs the coherent gain. The q terms
add about Kb / (3 s) of that. The loop, as the back end page gives it, per block with signal,
theta at block ends and F in cycles per block:

    ep = -p, ef = -f
    theta += kp ep,  F += ki ep + fk Kb ef,  and theta then runs on at F for the next block

The prediction is the sum, over every noise term, of its variance times the squared response
of theta to it. It is a linear prediction of the loop from the cross-correlation's SNR, and it
holds where a sub-block's SNR is about 10 or more and at least about Kb / 2. theta's errors are
taken at block ends. The loop update's latency (at most 200 clocks) is left out.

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
    if count == 1:
        return np.array([1.0]), np.array([0.0]), np.zeros(0), np.zeros(0)
    c = np.full(count, 2.0 / count)
    c[0] -= 1.0
    g = np.zeros(count)
    g[0] = -1.0 / (count - 1)
    g[-1] = 1.0 / (count - 1)
    l = np.arange(1, count, dtype=float)
    return c, g, (count - l) / count, np.full(count - 1, 1.0 / (count - 1))


def loop_step(state, ep, ef, kb, kp, ki, fk):
    """One block with signal. state = [theta at the block's end, F in cycles per block]."""
    theta, freq = state
    freq = freq + ki * ep + fk * (2 ** kb) * ef
    state[0] = theta + kp * ep + freq
    state[1] = freq


def response(kb, kp, ki, fk, which, count=100000):
    """theta at block ends after a unit of phase noise (which = 0) or trend noise (1) in block 0."""
    state = [0.0, 0.0]
    out = np.zeros(count)
    for k in range(count):
        # With no noise the block sees the residual of its last sub-block's centre, half a
        # sub-block before the end, and the trend -F / Kb
        ep = -(state[0] - state[1] / 2 ** (kb + 1))
        ef = -state[1] / 2 ** kb
        if k == 0:
            if which == 0:
                ep -= 1.0
            else:
                ef -= 1.0
        loop_step(state, ep, ef, kb, kp, ki, fk)
        out[k] = state[0]
        if k > 2000 and abs(state[0]) < 1e-18 and abs(state[1]) < 1e-18:
            return out[:k + 1]
    return out


def responses(kb, kp, ki, fk):
    """theta's responses to a unit of p noise and of f noise, padded to one length."""
    hp = response(kb, kp, ki, fk, 0)
    hf = response(kb, kp, ki, fk, 1)
    size = max(len(hp), len(hf))
    return np.pad(hp, (0, size - len(hp))), np.pad(hf, (0, size - len(hf)))


def noise_gain(kb, kp, ki, fk, snr=float("inf")):
    """theta's error variance per unit of one sub-block's phase noise variance 1 / (2 s)."""
    hp, hf = responses(kb, kp, ki, fk)
    c, g, cq, gq = weights(kb)
    linear = sum(np.sum((ci * hp + gi * hf) ** 2) for ci, gi in zip(c, g))
    product = sum(np.sum((ci * hp + gi * hf) ** 2) for ci, gi in zip(cq, gq))
    return float(linear + product / snr)


def stable(kb, kp, ki, fk):
    """Eigenvalues of the noiseless loop inside the unit circle."""
    # With ep = -theta + F / (2 Kb): F' = F + ki ep - fk F and theta' = theta + kp ep + F'
    half = 1.0 / 2 ** (kb + 1)
    a = np.array([[1.0 - kp - ki, 1.0 - fk + (kp + ki) * half], [-ki, 1.0 - fk + ki * half]])
    return bool(np.all(np.abs(np.linalg.eigvals(a)) < 1.0))


def predict_rms(ks, kb, snr_a, snr_b, kp, ki, fk):
    """Predicted RMS error of theta at block ends, in cycles."""
    snr = sub_snr(ks, snr_a, snr_b)
    variance = 1.0 / (2.0 * snr) / (2.0 * math.pi) ** 2
    return math.sqrt(variance * noise_gain(kb, kp, ki, fk, snr))


def monte_carlo(ks, kb, snr_a, snr_b, kp, ki, fk, blocks, seed, settle=300, fringe=0.0,
                lock_mag=512):
    """The page's detector and loop on synthetic sub-block means r0, unit signal per branch.

    fringe is a residual rate of B in cycles per sub-block. theta runs on at the loop's rate
    within the block. Only blocks that carry signal (256 nc >= lock_mag nref) update the loop.
    Returns theta's error at each block end after the settling blocks (cycles) and the share
    of blocks without signal.
    """
    rng = np.random.default_rng(seed)
    count = 2 ** kb
    na = 1.0 / snr_a
    nb = 1.0 / snr_b
    sigma = math.sqrt((na + nb + na * nb) / 2 ** ks / 2.0)
    nref = (1.0 + na) * (1.0 + nb) / 2 ** ks
    sub = np.arange(count, dtype=float)
    theta = 0.0
    freq = 0.0
    errors = []
    quiet = 0
    for block in range(blocks):
        # Residual of B at each sub-block (its centre), theta ramping at F through the block
        truth = fringe * (block * count + sub + 0.5)
        estimate = theta + freq * (sub + 0.5) / count
        r0 = np.exp(-2j * math.pi * (truth - estimate))
        r0 += sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))

        # X, delta, phi, C, p and f as the page gives them
        phi = 0.0
        delta = 0.0
        x = 0j
        c = r0[0]
        for k in range(1, count):
            x += r0[k] * np.conj(r0[k - 1])
            delta = math.atan2(x.imag, x.real) / (2.0 * math.pi)
            phi = (phi + delta + 0.5) % 1.0 - 0.5
            c += r0[k] * np.exp(-2j * math.pi * phi)
        p = (math.atan2(c.imag, c.real) / (2.0 * math.pi) + phi + 0.5) % 1.0 - 0.5
        f = delta if count > 1 else 0.0
        nc = float(np.mean(np.abs(r0) ** 2))

        # theta at the block's end; the steps land there and the new F runs from there
        theta += freq
        if block >= settle:
            errors.append((fringe * (block + 1) * count - theta + 0.5) % 1.0 - 0.5)
        if 256.0 * nc < lock_mag * nref:
            quiet += 1
            continue
        freq += ki * -p + fk * count * -f
        theta += kp * -p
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
                                keys["kp"], keys["ki"], keys["fk"])
        measured = float(np.sqrt(np.mean(errors ** 2)))
        check(abs(measured / predicted - 1.0) <= LIMIT,
              f"{args.measured}: RMS theta error {measured:.5f} cycles over {len(errors)} blocks, "
              f"prediction {predicted:.5f}, ratio {measured / predicted:.3f} (within 20%)")
        print(f"{passed} passed, {failed} failed")
        return 1 if failed else 0

    if args.predict:
        print(f"sub-block SNR {sub_snr(args.ks, args.snr_a, args.snr_b):.2f}, noise gain "
              f"{noise_gain(args.kb, args.kp, args.ki, args.fk):.5f}, stable "
              f"{stable(args.kb, args.kp, args.ki, args.fk)}, RMS theta error "
              f"{predict_rms(args.ks, args.kb, args.snr_a, args.snr_b, args.kp, args.ki, args.fk):.5f} cycles")
        return 0

    # Phase detector weights: p has the variance of one sub-block for any Kb, f none at Kb = 1
    for kb in (0, 1, 4, 8):
        c, g, _, _ = weights(kb)
        check(abs(float(np.sum(c ** 2)) - 1.0) < 1e-12 and abs(float(np.sum(c)) - 1.0) < 1e-12,
              f"Kb = {2 ** kb}: p's weights sum to 1 with squares summing to 1")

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
            x = 0j
            c = r0[0]
            for k in range(1, count):
                x += r0[k] * np.conj(r0[k - 1])
                phi += math.atan2(x.imag, x.real)
                c += r0[k] * np.exp(-1j * phi)
            ps.append(math.atan2(c.imag, c.real) + phi)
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
        ("equal branches, Kb 16, Bn 0.02", 8, 4, 0.25, 0.25, 0.02, 0.0, 0.0, 11),
        ("branches 6 dB apart, Kb 16, Bn 0.05", 10, 4, 0.25, 0.0625, 0.05, 0.0, 0.0, 12),
        ("equal branches, Kb 1, Bn 0.01", 10, 0, 0.25, 0.25, 0.01, 0.0, 0.0, 13),
        ("equal branches, Kb 16, Bn 0.01, frequency detector 0.005, residual fringe", 8, 4, 0.25,
         0.25, 0.01, 0.005, 2e-5, 14),
    ]
    for name, ks, kb, snr_a, snr_b, bn, fk, fringe, seed in points:
        kp, ki, fk = gains_for(bn, kb, fk)
        check(stable(kb, kp, ki, fk), f"{name}: kp {kp:.5f} ki {ki:.6f} fk {fk} give a stable loop")
        predicted = predict_rms(ks, kb, snr_a, snr_b, kp, ki, fk)
        errors, quiet = monte_carlo(ks, kb, snr_a, snr_b, kp, ki, fk, 12000, seed, fringe=fringe)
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
