#!/usr/bin/env python3
"""CRC-32 vectors for the output unit testbench, made and checked with zlib.

With --write the script makes the vectors and writes them as a SystemVerilog
include file. Without it, it checks every vector in the file against
zlib.crc32 and prints the count of passes and failures.
"""

import argparse
import random
import re
import sys
import zlib

LENGTHS = [0, 1, 2, 3, 4, 7, 8, 9, 15, 16, 17, 31, 60, 124, 251, 508, 1020, 2044, 6012]


def make_vectors():
    rng = random.Random(20261220)
    vectors = [b"123456789", b"\x00" * 16, b"\xff" * 16]
    for length in LENGTHS:
        vectors.append(bytes(rng.randrange(256) for _ in range(length)))
    return vectors


def write(path):
    vectors = make_vectors()
    with open(path, "w") as handle:
        handle.write("// CRC-32 vectors made by scripts/check_crc.py with zlib.crc32. Generated, do not edit.\n")
        handle.write(f"localparam int CRC_VECTOR_COUNT = {len(vectors)};\n")
        handle.write("string crc_vector_hex[CRC_VECTOR_COUNT] = '{\n")
        handle.write(",\n".join(f'    "{data.hex()}"' for data in vectors))
        handle.write("\n};\n")
        handle.write("bit [31:0] crc_vector_value[CRC_VECTOR_COUNT] = '{\n")
        handle.write(",\n".join(f"    32'h{zlib.crc32(data):08X}" for data in vectors))
        handle.write("\n};\n")


def check(path):
    text = open(path).read()
    hexes = re.findall(r'^\s*"([0-9a-f]*)"', text, re.M)
    values = re.findall(r"32'h([0-9A-F]{8})", text)
    passed = failed = 0
    if len(hexes) != len(values) or not hexes:
        print(f"{path}: {len(hexes)} vectors and {len(values)} values")
        failed += 1
    for data, value in zip(hexes, values):
        if zlib.crc32(bytes.fromhex(data)) == int(value, 16):
            passed += 1
        else:
            print(f"mismatch for {data[:32]}... : file {value}, zlib {zlib.crc32(bytes.fromhex(data)):08X}")
            failed += 1
    if zlib.crc32(b"123456789") != 0xCBF43926:
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("path")
    parser.add_argument("--write", action="store_true")
    args = parser.parse_args()
    if args.write:
        write(args.path)
        return 0
    return check(args.path)


if __name__ == "__main__":
    sys.exit(main())
