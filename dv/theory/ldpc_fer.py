#!/usr/bin/env python3
"""Frame error rate of the 6-bit decoder against its floating-point form, r12_k1024 at 25 iterations.

Both decoders run the layered normalized min-sum schedule, the stopping rule and the iteration
cap of the interface specification (section "LLR banks and decoder"), on the same frames. The
fixed-point one is the specified integer arithmetic on demapper LLRs, and its decisions are
compared bit for bit with the SystemVerilog reference model (bdg_ldpc_model). The floating-point
one keeps the channel LLRs unquantized and has no saturation, magnitude cap or rounding.
"""

import argparse
import json
import math
import os
import shutil
import subprocess
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CODES = os.path.join(ROOT, "dv", "tests", "cases", "codes")
BUILD = os.path.join(ROOT, "build", "theory", "ldpc_fer")

CODE_NAME = "r12_k1024"
ITER_CAP = 25
NORM = 12
POST_MAX = 511
MAG_MAX = 127
LLR_MAX = 31
TARGET_FER = 1e-2
TARGET_GAP_DB = 0.25


class Code:
    """One shipped code from its table words, with the geometry from codes.json."""

    def __init__(self, name):
        with open(os.path.join(CODES, "codes.json")) as handle:
            info = next(code for code in json.load(handle)["codes"] if code["name"] == name)
        self.name = name
        self.lift_m = info["lift_m"]
        self.z = 64 * self.lift_m
        self.rows = info["rows"]
        self.cols = info["cols"]
        self.info_cols = info["info_cols"]
        self.punct_mask = info["punct_mask"]
        self.k = info["k"]
        self.tx_bits = info["tx_bits"]

        words = []
        with open(os.path.join(CODES, f"{name}.hex")) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("//"):
                    words.append(int(line, 16))

        # Table words into layers of (column, shift)
        self.layers = [[]]
        for number, word in enumerate(words):
            shift = ((word >> 4) & 0x3F) * self.lift_m + (word & 0xF)
            column = (word >> 10) & 0x3F
            self.layers[-1].append((column, shift))
            if (word >> 16) & 1 and number != len(words) - 1:
                self.layers.append([])
        if len(self.layers) != self.rows:
            raise ValueError(f"{name}: {len(self.layers)} layers, {self.rows} rows expected")

        # Bit read by check t of each edge: column block c, bit (t + s) mod Z
        t = np.arange(self.z)
        self.index = [np.array([column * self.z + (t + shift) % self.z for column, shift in layer])
                      for layer in self.layers]
        self.bits = self.cols * self.z
        self.punctured = np.zeros(self.bits, dtype=bool)
        for column in range(self.cols):
            if (self.punct_mask >> column) & 1:
                self.punctured[column * self.z:(column + 1) * self.z] = True
        if int(np.count_nonzero(~self.punctured)) != self.tx_bits:
            raise ValueError(f"{name}: sent bits do not match the puncturing")

    def encode(self, info):
        """Back substitution in table order; info is (k, F) bits, the result (bits, F)."""
        frames = info.shape[1]
        word = np.zeros((self.bits, frames), dtype=np.uint8)
        word[:self.k] = info
        for row, layer in enumerate(self.layers):
            parity = self.info_cols + row
            accumulator = np.zeros((self.z, frames), dtype=np.uint8)
            others = [e for e, (column, _) in enumerate(layer) if column != parity]
            if len(others) != len(layer) - 1:
                raise ValueError(f"layer {row} does not bring in column {parity} once")
            for e in others:
                accumulator ^= word[self.index[row][e]]
            diagonal = next(e for e, (column, _) in enumerate(layer) if column == parity)
            word[self.index[row][diagonal]] = accumulator
        return word

    def syndrome_ok(self, word):
        """True for each frame whose bits satisfy every check."""
        ok = np.ones(word.shape[1], dtype=bool)
        for index in self.index:
            ok &= ~np.bitwise_xor.reduce(word[index], axis=0).any(axis=0)
        return ok


def decode(code, llr, fixed, iter_cap=ITER_CAP, norm=NORM):
    """Layered normalized min-sum over frames; llr is (bits, F).

    Returns the final posteriors and the iteration count and parity flag of every frame.
    """
    frames = llr.shape[1]
    dtype = np.int16 if fixed else np.float32
    post = llr.astype(dtype)
    post[code.punctured] = 0
    msgs = [np.zeros((len(index), code.z, frames), dtype=dtype) for index in code.index]
    scale = np.float32(norm / 16.0)

    final = np.zeros((code.bits, frames), dtype=dtype)
    iterations = np.zeros(frames, dtype=np.int32)
    parity = np.zeros(frames, dtype=bool)
    active = np.arange(frames)

    for iteration in range(1, max(iter_cap, 1) + 1):
        ok = np.ones(active.size, dtype=bool)
        for index, msg in zip(code.index, msgs):
            read = post[index]
            if fixed:
                q = np.clip(read - msg, -POST_MAX, POST_MAX)
                mag = np.minimum(np.abs(q), MAG_MAX)
            else:
                q = read - msg
                mag = np.abs(q)
            negative = q < 0

            # Two smallest magnitudes, the first on the lowest edge
            min1 = mag[0].copy()
            min2 = np.full_like(min1, np.iinfo(np.int16).max if fixed else np.inf)
            first = np.zeros(min1.shape, dtype=np.int8)
            for e in range(1, mag.shape[0]):
                lower = mag[e] < min1
                min2 = np.where(lower, min1, np.minimum(min2, mag[e]))
                first = np.where(lower, np.int8(e), first)
                min1 = np.minimum(min1, mag[e])
            sign = np.bitwise_xor.reduce(negative, axis=0)

            edge = np.arange(mag.shape[0], dtype=np.int8)[:, None, None]
            chosen = np.where(edge == first[None], min2[None], min1[None])
            if fixed:
                scaled = (chosen * norm) >> 4
            else:
                scaled = chosen * scale
            new_msg = np.where(negative ^ sign[None], -scaled, scaled)
            updated = q + new_msg
            if fixed:
                updated = np.clip(updated, -POST_MAX, POST_MAX)

            # Stopping rule on the posteriors as read and as written
            read_negative = read < 0
            ok &= ~np.bitwise_xor.reduce(read_negative, axis=0).any(axis=0)
            ok &= ~(read_negative != (updated < 0)).any(axis=(0, 1))

            post[index] = updated
            msg[...] = new_msg

        done = ok | (iteration >= iter_cap)
        if done.any():
            finished = active[done]
            final[:, finished] = post[:, done]
            iterations[finished] = iteration
            parity[finished] = ok[done]
            keep = ~done
            active = active[keep]
            post = post[:, keep]
            msgs = [msg[:, :, keep] for msg in msgs]
        if active.size == 0:
            break
    return final, iterations, parity


def demapper_llr(received, esn0, llr_scale):
    """6-bit LLRs with the demapper's BPSK gain at ideal estimates (A = 1, N0 = 1 / (Es/N0))."""
    gain = 4.0 * esn0 * llr_scale / 16.0
    return np.clip(np.floor(received * gain + 0.5), -LLR_MAX, LLR_MAX)


def channel(code, rng, frames, ebn0_db):
    """Random codewords, BPSK over AWGN; returns the codewords and the received values (bits, F)."""
    info = rng.integers(0, 2, size=(code.k, frames), dtype=np.uint8)
    word = code.encode(info)
    esn0 = 10.0 ** (ebn0_db / 10.0) * code.k / code.tx_bits
    sigma = math.sqrt(1.0 / (2.0 * esn0))
    received = (1.0 - 2.0 * word) + sigma * rng.standard_normal(word.shape)
    received[code.punctured] = 0.0
    return word, received, esn0


def measure_point(code, ebn0_db, args, seed, checks):
    """Both decoders on the same frames until each has enough frame errors or the frame limit."""
    rng = np.random.default_rng(seed)
    frames = 0
    errors = {"fixed": 0, "float": 0}
    iterations = {"fixed": 0, "float": 0}
    while frames < args.max_frames and min(errors.values()) < args.errors:
        batch = min(args.batch, args.max_frames - frames)
        word, received, esn0 = channel(code, rng, batch, ebn0_db)
        if frames == 0:
            checks.check(bool(code.syndrome_ok(word).all()),
                         f"an encoded frame at {ebn0_db:.2f} dB breaks a parity check")
        llr_fixed = demapper_llr(received, esn0, args.llr_scale)
        llr_float = 4.0 * esn0 * received
        for name, llr, fixed in (("fixed", llr_fixed, True), ("float", llr_float, False)):
            post, count, _ = decode(code, llr, fixed)
            errors[name] += int(((post[:code.k] < 0) != word[:code.k]).any(axis=0).sum())
            iterations[name] += int(count.sum())
        frames += batch
    return frames, errors, {name: iterations[name] / frames for name in iterations}


def crossing(points):
    """Eb/N0 where log10 FER falls through the target, linear between the bracketing points."""
    for (x0, f0), (x1, f1) in zip(points, points[1:]):
        if f0 >= TARGET_FER > f1:
            if f1 == 0:
                return None
            y0, y1, y = math.log10(f0), math.log10(f1), math.log10(TARGET_FER)
            return x0 + (y0 - y) / (y0 - y1) * (x1 - x0)
    return None


class Checks:

    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, condition, text):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL: {text}")


def reference_check(code, args, checks):
    """Decode frames with the SystemVerilog reference model and compare every decision."""
    rng = np.random.default_rng(args.seed + 7)
    llr_rows = []
    for ebn0_db in (0.5, 1.25, 1.75, 2.5):
        word, received, esn0 = channel(code, rng, args.reference_frames, ebn0_db)
        llr_rows.append(demapper_llr(received, esn0, args.llr_scale).astype(np.int64))
    llr = np.concatenate(llr_rows, axis=1)
    frames = llr.shape[1]

    os.makedirs(BUILD, exist_ok=True)
    vectors = os.path.join(BUILD, "llr.txt")
    results = os.path.join(BUILD, "decisions.txt")
    np.savetxt(vectors, llr.T, fmt="%d")
    binary = os.path.join(BUILD, "obj", "bdg_ldpc_vectors")
    sources = [os.path.join(ROOT, path) for path in
               ("dv/theory/bdg_ldpc_vectors.sv", "dv/common/bdg_ldpc_model.sv",
                "dv/common/bdg_codes_pkg.sv")]
    if not os.path.exists(binary) or os.path.getmtime(binary) < max(map(os.path.getmtime, sources)):
        if shutil.which("verilator") is None:
            checks.check(False, "Verilator is not on the path, so the reference model cannot run")
            return
        command = ["verilator", "--binary", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "+incdir+" + os.path.join(ROOT, "dv", "common"),
                   os.path.join(ROOT, "dv", "common", "bdg_codes_pkg.sv"),
                   os.path.join(ROOT, "dv", "theory", "bdg_ldpc_vectors.sv"),
                   "--top-module", "bdg_ldpc_vectors", "--Mdir", os.path.join(BUILD, "obj"),
                   "-o", "bdg_ldpc_vectors", "-CFLAGS", "-O1"]
        result = subprocess.run(command, cwd=BUILD, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
        if result.returncode != 0 or not os.path.exists(binary):
            sys.stdout.write(result.stdout.decode(errors="replace")[-3000:])
            checks.check(False, "the reference model program did not build")
            return
    if os.path.exists(results):
        os.remove(results)
    index = next(k for k, name in enumerate(code_names()) if name == code.name)
    command = [binary, f"+code={index}", f"+frames={frames}", f"+cap={ITER_CAP}", f"+norm={NORM}",
               f"+in={vectors}", f"+out={results}"]
    result = subprocess.run(command, cwd=BUILD, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not os.path.exists(results):
        sys.stdout.write(result.stdout.decode(errors="replace")[-3000:])
        checks.check(False, "the reference model program did not run")
        return

    expected = np.loadtxt(results, dtype=np.int64, ndmin=2)
    if expected.shape != (frames, 2 + code.bits):
        checks.check(False, f"reference output has shape {expected.shape}")
        return
    post, iterations, parity = decode(code, llr, True)
    same = ((iterations == expected[:, 0]) & (parity == expected[:, 1].astype(bool)) &
            (post.T == expected[:, 2:]).all(axis=1))
    for frame in np.flatnonzero(~same)[:5]:
        print(f"reference frame {frame}: model {expected[frame, 0]} iterations parity "
              f"{expected[frame, 1]}, here {iterations[frame]} iterations parity {int(parity[frame])}, "
              f"{int((post[:, frame] != expected[frame, 2:]).sum())} posteriors differ")
    checks.check(bool(same.all()), f"{int((~same).sum())} of {frames} frames differ from the reference model")
    print(f"reference model: {frames} frames, {int(same.sum())} identical in iterations, parity "
          f"and every posterior, {int(parity.sum())} with parity met, mean {iterations.mean():.2f} "
          f"iterations")


def code_names():
    with open(os.path.join(CODES, "codes.json")) as handle:
        return [code["name"] for code in json.load(handle)["codes"]]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--full", action="store_true",
                        help="100 frame errors per point and up to 40,000 frames")
    parser.add_argument("--errors", type=int, help="frame errors per point and decoder")
    parser.add_argument("--max-frames", type=int, help="frame limit per point")
    parser.add_argument("--start", type=float, default=1.5, help="first Eb/N0 in dB")
    parser.add_argument("--step", type=float, default=0.25, help="Eb/N0 step in dB")
    parser.add_argument("--llr-scale", type=int, default=40, help="demapper llr_scale")
    parser.add_argument("--batch", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=20250611)
    parser.add_argument("--reference-frames", type=int, default=25,
                        help="frames per Eb/N0 compared with the SystemVerilog model")
    args = parser.parse_args()
    if args.errors is None:
        args.errors = 100 if args.full else 40
    if args.max_frames is None:
        args.max_frames = 40000 if args.full else 12000

    checks = Checks()
    code = Code(CODE_NAME)
    started = time.time()
    reference_check(code, args, checks)

    print(f"{code.name}: {ITER_CAP} iterations, normalization {NORM}/16, llr_scale {args.llr_scale}, "
          f"{args.errors} frame errors or {args.max_frames} frames per point")
    print(f"{'Eb/N0':>6} {'Es/N0':>6} {'frames':>7} {'FER fixed':>10} {'FER float':>10} "
          f"{'iter fixed':>10} {'iter float':>10}")
    curves = {"fixed": [], "float": []}
    ebn0_db = args.start
    point = 0
    while True:
        frames, errors, iterations = measure_point(code, ebn0_db, args, args.seed + 1000 * point, checks)
        fer = {name: errors[name] / frames for name in errors}
        esn0_db = ebn0_db + 10.0 * math.log10(code.k / code.tx_bits)
        print(f"{ebn0_db:6.2f} {esn0_db:6.2f} {frames:7d} {fer['fixed']:10.2e} {fer['float']:10.2e} "
              f"{iterations['fixed']:10.2f} {iterations['float']:10.2f}", flush=True)
        for name in curves:
            curves[name].append((ebn0_db, fer[name]))
        if point == 0 and min(fer.values()) < TARGET_FER:
            if ebn0_db - args.step < -1.0:
                break
            ebn0_db -= args.step
            curves = {"fixed": [], "float": []}
            continue
        if max(fer.values()) < TARGET_FER or ebn0_db > 6.0:
            break
        ebn0_db += args.step
        point += 1

    at_target = {name: crossing(curves[name]) for name in curves}
    for name in curves:
        checks.check(at_target[name] is not None,
                     f"the {name} curve does not cross FER {TARGET_FER:g} between measured points")
    if None not in at_target.values():
        gap = at_target["fixed"] - at_target["float"]
        print(f"Eb/N0 at FER {TARGET_FER:g}: fixed {at_target['fixed']:.3f} dB, "
              f"float {at_target['float']:.3f} dB, gap {gap:.3f} dB (target {TARGET_GAP_DB} dB)")
        checks.check(gap <= TARGET_GAP_DB, f"gap {gap:.3f} dB exceeds {TARGET_GAP_DB} dB")
    print(f"run time {time.time() - started:.0f} s")
    print(f"{checks.passed} passed, {checks.failed} failed")
    return 1 if checks.failed else 0


if __name__ == "__main__":
    sys.exit(main())
