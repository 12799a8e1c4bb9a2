#!/usr/bin/env python3
"""Frame error rate of a shipped code over BPSK and AWGN, in floating point and in the 6-bit decoder."""

import argparse
import json
import math
import multiprocessing
import os
import sys
import time

import numpy as np

import ldpc_fer

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CODES = os.path.join(ROOT, "dv", "tests", "cases", "codes")

PHI_MIN = 1e-12
PHI_MAX = 60.0


class ShippedCode:
    """A code as its table words give it, with the geometry of codes.json."""

    def __init__(self, name):
        with open(os.path.join(CODES, "codes.json")) as handle:
            info = next(code for code in json.load(handle)["codes"] if code["name"] == name)
        self.name = name
        self.lift_m = info["lift_m"]
        self.z = 64 * self.lift_m
        self.cols = info["cols"]
        self.info_cols = info["info_cols"]
        self.k = info["k"]
        self.bits = self.cols * self.z
        self.sent = np.array([not (info["punct_mask"] >> (bit // self.z)) & 1
                              for bit in range(self.bits)])
        self.punctured = ~self.sent

        # Table words into layers of (column, shift)
        layers = [[]]
        with open(os.path.join(CODES, f"{name}.hex")) as handle:
            words = [int(line, 16) for line in (raw.strip() for raw in handle)
                     if line and not line.startswith("//")]
        for number, word in enumerate(words):
            shift = (word >> 4 & 0x3F) * self.lift_m + (word & 0xF)
            layers[-1].append((word >> 10 & 0x3F, shift))
            if word >> 16 & 1 and number < len(words) - 1:
                layers.append([])
        if len(layers) != info["rows"] or self.k != self.info_cols * self.z:
            raise ValueError(f"{name}: table and geometry disagree")
        if int(self.sent.sum()) != info["tx_bits"]:
            raise ValueError(f"{name}: sent bits do not match the puncturing")

        # Check t of a layer reads bit (t + s) mod Z of each column block
        check = np.arange(self.z)
        self.layers = layers
        self.index = [np.array([column * self.z + (check + shift) % self.z
                                for column, shift in layer]) for layer in layers]

    def encode(self, message):
        """Back substitution in table order, message (k, F) to codewords (bits, F)."""
        word = np.zeros((self.bits, message.shape[1]), dtype=np.uint8)
        word[:self.k] = message
        for row, (layer, index) in enumerate(zip(self.layers, self.index)):
            diagonal = [edge for edge, (column, shift) in enumerate(layer)
                        if column == self.info_cols + row and shift == 0]
            if len(diagonal) != 1:
                raise ValueError(f"layer {row} does not bring in column {self.info_cols + row}")
            others = [edge for edge in range(len(layer)) if edge != diagonal[0]]
            word[index[diagonal[0]]] = np.bitwise_xor.reduce(word[index[others]], axis=0)
        return word

    def satisfied(self, hard):
        """Per frame, whether the hard decisions (bits, F) meet every check."""
        ok = np.ones(hard.shape[1], dtype=bool)
        for index in self.index:
            ok &= ~np.bitwise_xor.reduce(hard[index], axis=0).any(axis=0)
        return ok


def phi(value):
    return -np.log(np.tanh(np.clip(value, PHI_MIN, PHI_MAX) / 2.0))


def decode(code, llr, iterations, algorithm, norm):
    """Layered decoding of (bits, F) channel LLRs, stopping once every check holds.

    Returns the final posteriors and each frame's iteration count.
    """
    post = llr.copy()
    messages = [np.zeros((len(index), code.z, llr.shape[1])) for index in code.index]
    final = np.zeros_like(post)
    used = np.zeros(llr.shape[1], dtype=np.int32)
    active = np.arange(llr.shape[1])

    for iteration in range(1, iterations + 1):
        for index, message in zip(code.index, messages):
            extrinsic = post[index] - message
            negative = extrinsic < 0
            sign = np.where(negative ^ np.bitwise_xor.reduce(negative, axis=0), -1.0, 1.0)
            magnitude = np.abs(extrinsic)
            if algorithm == "sum-product":
                terms = phi(magnitude)
                update = phi(terms.sum(axis=0) - terms)
            else:
                order = np.argsort(magnitude, axis=0)
                smallest = np.take_along_axis(magnitude, order[:2], axis=0)
                update = np.where(np.arange(len(index))[:, None, None] == order[0],
                                  smallest[1], smallest[0]) * norm
            message[...] = sign * update
            post[index] = extrinsic + message

        done = code.satisfied((post < 0).astype(np.uint8)) | (iteration == iterations)
        if done.any():
            final[:, active[done]] = post[:, done]
            used[active[done]] = iteration
            active = active[~done]
            post = post[:, ~done]
            messages = [message[:, :, ~done] for message in messages]
        if active.size == 0:
            break
    return final, used


def frames_at(code, ebn0_db, rng, count):
    """Random codewords over BPSK and AWGN; returns the codewords, received values and Es/N0."""
    esn0 = 10.0 ** (ebn0_db / 10.0) * code.k / int(code.sent.sum())
    word = code.encode(rng.integers(0, 2, size=(code.k, count), dtype=np.uint8))
    received = (1.0 - 2.0 * word) + math.sqrt(1.0 / (2.0 * esn0)) * rng.standard_normal(word.shape)
    return word, np.where(code.sent[:, None], received, 0.0), esn0


def demapper_gain(code, received, esn0, scale, block, rng):
    """The demapper's BPSK gain per bit, ideal or from M2M4 blocks of the payload.

    Block b takes the estimate of block b - 2, and the first two take the ideal gain in place of
    the preamble estimate. A block with Es or N0 at or below 0 keeps the gain in use.
    """
    ideal = 4.0 * esn0 * scale / 16.0
    if not block:
        return ideal
    rail = received[code.sent]
    quadrature = math.sqrt(1.0 / (2.0 * esn0)) * rng.standard_normal(rail.shape)
    blocks = rail.shape[0] // block
    power = (rail[:blocks * block] ** 2 + quadrature[:blocks * block] ** 2).reshape(
        blocks, block, -1)
    m2 = power.mean(axis=1)
    m4 = (power ** 2).mean(axis=1)
    signal = np.sqrt(np.maximum(0.0, 2.0 * m2 ** 2 - m4))
    noise = m2 - signal
    estimate = 4.0 * np.sqrt(signal) / np.where(noise > 0, noise, 1.0) * scale / 16.0
    valid = (signal > 0) & (noise > 0)

    gains = np.full((blocks + 1, rail.shape[1]), ideal)
    for number in range(2, blocks + 1):
        gains[number] = np.where(valid[number - 2], estimate[number - 2], gains[number - 1])
    per_symbol = np.repeat(gains, block, axis=0)[:rail.shape[0]]
    gain = np.zeros(received.shape)
    gain[code.sent] = per_symbol
    return gain


def permanent(matrix):
    """Ryser's formula over every subset of the columns."""
    size = matrix.shape[1]
    subsets = (np.arange(1 << size)[:, None] >> np.arange(size)) & 1
    products = np.prod(matrix @ subsets.T, axis=0)
    signs = np.where((size - subsets.sum(axis=1)) % 2, -1, 1)
    return int((signs * products).sum())


def permanent_bound(code, blocks):
    """Base rows that the column blocks meet, and the sum of the permanents of the minors.

    When the blocks meet one row fewer than their number, every choice of shifts leaves a
    nonzero codeword on them of weight at most that sum.
    """
    base = np.zeros((len(code.layers), code.cols), dtype=int)
    for row, layer in enumerate(code.layers):
        for column, _ in layer:
            base[row, column] = 1
    rows = [row for row in range(base.shape[0]) if base[row, blocks].any()]
    if len(rows) != len(blocks) - 1 or len(rows) > 20:
        return rows, None
    sub = base[np.ix_(rows, blocks)]
    return rows, sum(permanent(np.delete(sub, column, axis=1)) for column in range(len(blocks)))


def measure(job):
    """Frames at one point until enough of them fail or the frame limit.

    The decoder of a job is "float", or the llr_scale, normalization and M2M4 block length of the
    6-bit decoder (0 for the ideal gain). A frame fails when its information bits are wrong or
    its parity is unmet.
    """
    name, ebn0_db, decoder, seed, frames_max, errors_max, args = job
    code = ShippedCode(name)
    rng = np.random.default_rng(seed)
    count = {"frames": 0, "errors": 0, "undetected": 0, "unmet": 0, "unmet_right": 0, "iterations": 0,
             "lightest": 0, "blocks": []}
    while count["frames"] < frames_max and count["errors"] + count["unmet_right"] < errors_max:
        batch = min(args.batch, frames_max - count["frames"])
        word, received, esn0 = frames_at(code, ebn0_db, rng, batch)
        if count["frames"] == 0 and not code.satisfied(word).all():
            raise ValueError(f"{code.name}: an encoded frame breaks a check")
        if decoder == "float":
            post, used = decode(code, 4.0 * esn0 * received, args.iterations, args.algorithm, args.norm)
            unmet = ~code.satisfied((post < 0).astype(np.uint8))
        else:
            scale, norm, block = decoder
            gain = demapper_gain(code, received, esn0, scale, block, rng)
            llr = np.clip(np.floor(received * gain + 0.5), -ldpc_fer.LLR_MAX, ldpc_fer.LLR_MAX)
            post, used, parity = ldpc_fer.decode(code, llr, True, ldpc_fer.ITER_CAP, norm)
            unmet = ~parity
        wrong = ((post[:code.k] < 0) != word[:code.k]).any(axis=0)
        count["frames"] += batch
        count["errors"] += int(wrong.sum())
        count["undetected"] += int((wrong & ~unmet).sum())

        # Weight of the codeword between the sent one and an undetected error
        for frame in np.flatnonzero(wrong & ~unmet):
            difference = np.flatnonzero((post[:, frame] < 0) != word[:, frame])
            if not count["lightest"] or difference.size < count["lightest"]:
                count["lightest"] = difference.size
                count["blocks"] = sorted(set((difference // code.z).tolist()))
        count["unmet"] += int(unmet.sum())
        count["unmet_right"] += int((unmet & ~wrong).sum())
        count["iterations"] += int(used.sum())
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--code", default="r12_k16384")
    parser.add_argument("--ebn0", type=float, nargs="+", default=[0.8, 1.0, 1.2, 1.5, 2.0, 3.0])
    parser.add_argument("--algorithm", choices=("sum-product", "min-sum"), default="sum-product")
    parser.add_argument("--norm", type=float, default=0.75, help="floating-point min-sum normalization")
    parser.add_argument("--iterations", type=int, default=50, help="floating-point iteration cap")
    parser.add_argument("--frames", type=int, default=1000, help="frame limit per point")
    parser.add_argument("--errors", type=int, default=50, help="failed frames that end a point")
    parser.add_argument("--fixed-ebn0", type=float, default=3.0,
                        help="Eb/N0 of the 6-bit decoder's rows (0 to leave them out)")
    parser.add_argument("--batch", type=int, default=50)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=20261221)
    args = parser.parse_args()

    started = time.time()
    jobs = [(args.code, ebn0_db, "float", args.seed + number, args.frames, args.errors, args)
            for number, ebn0_db in enumerate(args.ebn0)]
    settings = ([(16, 12, 0), (40, 12, 0), (40, 13, 0), (40, 12, 128), (40, 12, 1024)]
                if args.fixed_ebn0 else [])
    jobs += [(args.code, args.fixed_ebn0, setting, args.seed + 100 + number, args.frames,
              args.errors, args) for number, setting in enumerate(settings)]
    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(measure, jobs, chunksize=1)

    code = ShippedCode(args.code)
    rate = code.k / int(code.sent.sum())
    method = args.algorithm + (f" x {args.norm:g}" if args.algorithm == "min-sum" else "")
    print(f"{code.name}: floating-point layered {method}, at most {args.iterations} iterations, "
          f"exact LLRs, {args.errors} frame errors or {args.frames} frames per point, seed {args.seed}")
    header = (f"{'Eb/N0':>6} {'Es/N0':>6} {'frames':>6} {'errors':>6} {'FER':>9} "
              f"{'undetected':>10} {'lightest':>8} {'unmet':>6} {'unmet, info right':>17} {'iter':>6}")
    print(header)
    for (_, ebn0_db, decoder, *_), count in zip(jobs, results):
        if decoder != "float" and ebn0_db == args.fixed_ebn0 and decoder == settings[0]:
            print(f"{code.name}: 6-bit layered min-sum of the decoder, {ldpc_fer.ITER_CAP} iterations, "
                  "demapper LLRs with the ideal gain (M2M4 0) or the gain of M2M4 blocks")
            print(f"{'scale':>5} {'norm':>4} {'M2M4':>5} " + header)
        prefix = "" if decoder == "float" else f"{decoder[0]:5d} {decoder[1]:4d} {decoder[2]:5d} "
        frames = count["frames"]
        print(f"{prefix}{ebn0_db:6.2f} {ebn0_db + 10 * math.log10(rate):6.2f} {frames:6d} "
              f"{count['errors']:6d} {count['errors'] / frames:9.2e} {count['undetected']:10d} "
              f"{count['lightest'] or '-':>8} {count['unmet']:6d} "
              f"{count['unmet_right']:17d} {count['iterations'] / frames:6.2f}")
    lightest = min((count for count in results if count["lightest"]), default=None,
                   key=lambda count: count["lightest"])
    if lightest:
        rows, bound = permanent_bound(code, lightest["blocks"])
        print(f"lightest codeword behind an undetected error: weight {lightest['lightest']}, "
              f"column blocks {lightest['blocks']}, base rows {rows}, permanent bound "
              f"{bound if bound is not None else 'not computed'}")
    print(f"run time {time.time() - started:.0f} s with {args.jobs} jobs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
