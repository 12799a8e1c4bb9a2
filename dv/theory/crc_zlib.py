#!/usr/bin/env python3
"""CRC-32 of the SystemVerilog model against zlib."""

import sys
import zlib

import model_build


def main():
    passed = failed = 0
    try:
        path = model_build.run("crc", "crc_vectors.txt", "+seed=11")
    except RuntimeError as error:
        print(f"model program: {error}")
        print("0 passed, 1 failed")
        return 1
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            data = bytes.fromhex(words[1]) if len(words) > 1 else b""
            model = int(words[0], 16)
            expected = zlib.crc32(data)
            if model == expected:
                passed += 1
            else:
                failed += 1
                print(f"vector {number}: {len(data)} bytes, model {model:08x}, zlib {expected:08x}")
    if passed + failed < 200:
        print(f"only {passed + failed} vectors written, 200 expected")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
