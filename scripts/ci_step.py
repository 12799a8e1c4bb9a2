#!/usr/bin/env python3
"""Run one CI step; a failure counts only if the step is not a listed known issue."""

import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def main():
    if len(sys.argv) < 3:
        print("usage: ci_step.py NAME COMMAND...")
        return 2
    name, command = sys.argv[1], sys.argv[2:]
    known = {}
    with open(os.path.join(ROOT, "dv", "known_issues.list")) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                known[key] = reason
    code = subprocess.call(command, cwd=ROOT)
    if code == 0:
        print(f"step {name}: passed")
        return 0
    if name in known:
        print(f"step {name}: failed as a listed known issue: {known[name]}")
        return 0
    print(f"step {name}: failed")
    return code


if __name__ == "__main__":
    sys.exit(main())
