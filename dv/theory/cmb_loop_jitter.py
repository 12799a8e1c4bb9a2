#!/usr/bin/env python3
"""Combiner phase loop: linear prediction of theta's RMS error and a Monte Carlo check of it.

The block's coherent sum C of Ks Kb pairs has a signal part Ks Kb sqrt(Sa Sb) and a noise power of
Ks Kb (Sa Nb + Sb Na + Na Nb), so its SNR is N / (1/ra + 1/rb + 1/(ra rb)) with ra, rb the
branches' SNR per pair and N = Ks Kb. The phase detector's noise is then 1 / (2 SNR) rad^2. The
loop sees it through its closed-loop response from detector noise to theta, whose squared sum is
computed from the update equations below, so theta's error variance is the product.

The prediction holds where the SNR of one sub-block's R0 is about 10 or more. Below that, the
phase trend the block takes out is estimated from the same noisy sums, and a few blocks lose
their coherent sum: at Kb = 16 the Monte Carlo's RMS error is 1.25 times the prediction at a
sub-block SNR of 1.5 and 1.7 times at 0.76, with 9% and 37% bad blocks.

Without arguments the script checks itself: the prediction against a Monte Carlo of the loop on
synthetic sub-block sums R0, at three operating points. With --measured FILE it checks a run's
theta errors against the prediction (within 20%), for the combiner's loop jitter target.
"""

import argparse
import math
import sys

import numpy as np

LIMIT = 0.20


def block_snr(ks, kb, snr_a, snr_b):
    """SNR of the block's coherent R0, from the branches' SNR per pair (linear)."""
    return ks * kb / (1.0 / snr_a + 1.0 / snr_b + 1.0 / (snr_a * snr_b))


def detector_variance(snr):
    """Phase detector noise in cycles^2 for a coherent sum of this SNR."""
    return 1.0 / (2.0 * snr) / (2.0 * math.pi) ** 2


def loop_step(state, error, kp, ki):
    """One good block. state = [theta at the block centre, frequency in cycles per block].

    The block's error moves theta by kp error at the block's end and the frequency by ki error;
    the frequency turns theta continuously, so the next centre is one block of the old frequency
    and half a block of the new frequency's change further on.
    """
    theta, freq = state
    state[0] = theta + freq + kp * error + 0.5 * ki * error
    state[1] = freq + ki * error


def noise_gain(kp, ki, count=200000):
    """Sum of the squared response of theta to a unit detector impulse."""
    state = [0.0, 0.0]
    total = 0.0
    for k in range(count):
        error = (1.0 if k == 0 else 0.0) - state[0]
        loop_step(state, error, kp, ki)
        total += state[0] ** 2
        if k > 1000 and state[0] ** 2 < 1e-30 and abs(state[1]) < 1e-30:
            break
    return total


def stable(kp, ki):
    """Roots of the characteristic polynomial inside the unit circle."""
    # theta_c(k+1) = theta_c(k) + F(k) - (kp + ki/2) theta_c(k); F(k+1) = F(k) - ki theta_c(k)
    a = np.array([[1.0 - kp - 0.5 * ki, 1.0], [-ki, 1.0]])
    return bool(np.all(np.abs(np.linalg.eigvals(a)) < 1.0))


def predict_rms(ks, kb, snr_a, snr_b, kp, ki):
    """Predicted RMS error of theta in cycles."""
    return math.sqrt(detector_variance(block_snr(ks, kb, snr_a, snr_b)) * noise_gain(kp, ki))


def monte_carlo(ks, kb, snr_a, snr_b, kp, ki, blocks, seed, settle=200, fringe=0.0,
                lock_phase=0.0625):
    """The loop on synthetic sub-block sums: Kb sums of Ks pairs per block, each with its true
    residual phase, derotated by the block's phase trend as the back end does, then the phase of
    the coherent sum. Unit signal on both branches; fringe is a residual rate in cycles per
    sub-block that the loop's frequency integrator must take out. Only good blocks, whose phase
    is within lock_phase cycles, update the loop. Returns theta's error at each block centre
    after the settling blocks, in cycles, and the share of bad blocks."""
    rng = np.random.default_rng(seed)
    na = 1.0 / snr_a
    nb = 1.0 / snr_b
    sigma = math.sqrt(ks * (na + nb + na * nb) / 2.0)
    theta = 0.0
    freq = 0.0
    errors = []
    bad = 0
    centre = 0.5 * (kb - 1)
    sub = np.arange(kb, dtype=float)
    for block in range(blocks):
        truth = fringe * (block * kb + sub)
        estimate = theta + freq * (sub - centre) / kb
        residual = truth - estimate
        r0 = ks * np.exp(-2j * math.pi * residual)
        r0 += sigma * (rng.standard_normal(kb) + 1j * rng.standard_normal(kb))
        cross = np.sum(r0[1:] * np.conj(r0[:-1])) if kb > 1 else 1.0
        step = math.atan2(cross.imag, cross.real) if kb > 1 else 0.0
        coherent = np.sum(r0 * np.exp(-1j * step * (sub - centre)))
        error = -math.atan2(coherent.imag, coherent.real) / (2.0 * math.pi)
        if block >= settle:
            wrapped = (fringe * (block * kb + centre) - theta + 0.5) % 1.0 - 0.5
            errors.append(wrapped)
        if abs(error) > lock_phase:
            bad += 1
            theta += freq
            continue
        state = [theta, freq]
        loop_step(state, error, kp, ki)
        theta, freq = state
    return np.array(errors), bad / blocks


def gains_for(bn):
    """Second-order gains for a noise bandwidth bn per block, damping 0.707."""
    zeta = 0.7071
    wn = 8.0 * zeta * bn / (4.0 * zeta * zeta + 1.0)
    return 2.0 * zeta * wn, wn * wn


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
    parser.add_argument("--measured", help="theta errors of a run, with ks kb snr_a snr_b kp ki in its header")
    parser.add_argument("--predict", action="store_true", help="print the prediction for the arguments below")
    parser.add_argument("--ks", type=int, default=256)
    parser.add_argument("--kb", type=int, default=16)
    parser.add_argument("--snr-a", type=float, default=0.5, help="branch A SNR per pair, linear")
    parser.add_argument("--snr-b", type=float, default=0.5, help="branch B SNR per pair, linear")
    parser.add_argument("--kp", type=float, default=None)
    parser.add_argument("--ki", type=float, default=None)
    parser.add_argument("--bn", type=float, default=0.02, help="noise bandwidth per block when kp, ki are not given")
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
        needed = ("ks", "kb", "snr_a", "snr_b", "kp", "ki")
        missing = [key for key in needed if key not in keys]
        if missing or len(errors) < 100:
            print(f"{args.measured}: missing {', '.join(missing) or 'nothing'}, {len(errors)} errors")
            print("0 passed, 1 failed")
            return 1
        predicted = predict_rms(int(keys["ks"]), int(keys["kb"]), keys["snr_a"], keys["snr_b"],
                                keys["kp"], keys["ki"])
        measured = float(np.sqrt(np.mean(errors ** 2)))
        check(abs(measured / predicted - 1.0) <= LIMIT,
              f"{args.measured}: RMS theta error {measured:.5f} cycles over {len(errors)} blocks, "
              f"prediction {predicted:.5f}, ratio {measured / predicted:.3f} (within 20%)")
        print(f"{passed} passed, {failed} failed")
        return 1 if failed else 0

    if args.predict:
        kp, ki = (args.kp, args.ki) if args.kp is not None else gains_for(args.bn)
        print(f"block SNR {block_snr(args.ks, args.kb, args.snr_a, args.snr_b):.2f}, "
              f"noise gain {noise_gain(kp, ki):.5f}, stable {stable(kp, ki)}, "
              f"RMS theta error {predict_rms(args.ks, args.kb, args.snr_a, args.snr_b, kp, ki):.5f} cycles")
        return 0

    # The noise gain of a first-order loop (ki = 0) is kp / (2 - kp) in closed form
    for kp in (0.05, 0.3):
        gain = noise_gain(kp, 0.0)
        exact = kp / (2.0 - kp)
        check(abs(gain / exact - 1.0) < 1e-6,
              f"first-order loop kp {kp}: noise gain {gain:.6f}, closed form {exact:.6f}")

    # Monte Carlo of the loop on synthetic R0 against the prediction. Es/N0 -3 dB per branch at
    # 2 pairs per symbol is an SNR of 0.25 per pair; 6 dB apart gives 0.25 and 0.0625.
    points = [
        ("equal branches, Bn 0.02", 256, 16, 0.25, 0.25, 0.02, 0.0, 11),
        ("branches 6 dB apart, Bn 0.05", 1024, 16, 0.25, 0.0625, 0.05, 0.0, 12),
        ("equal branches, Bn 0.01, residual fringe", 256, 16, 0.25, 0.25, 0.01, 2e-5, 13),
    ]
    for name, ks, kb, snr_a, snr_b, bn, fringe, seed in points:
        kp, ki = gains_for(bn)
        check(stable(kp, ki), f"{name}: kp {kp:.5f} ki {ki:.6f} give a stable loop")
        predicted = predict_rms(ks, kb, snr_a, snr_b, kp, ki)
        errors, bad = monte_carlo(ks, kb, snr_a, snr_b, kp, ki, 20000, seed, fringe=fringe)
        measured = float(np.sqrt(np.mean(errors ** 2)))
        check(abs(measured / predicted - 1.0) <= LIMIT,
              f"{name}: block SNR {block_snr(ks, kb, snr_a, snr_b):.1f}, Monte Carlo RMS "
              f"{measured:.5f} cycles, prediction {predicted:.5f}, ratio {measured / predicted:.3f}, "
              f"{100.0 * bad:.2f}% bad blocks")
        check(abs(float(np.mean(errors))) < 0.2 * predicted,
              f"{name}: mean theta error {float(np.mean(errors)):.6f} cycles under a fifth of the RMS")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
