#!/usr/bin/env python3
"""Trace the timing unit in chosen tests and compare two sets of traces.

run:     tim_trace.py run --out DIR --sim verilator TEST...
compare: tim_trace.py compare BEFORE AFTER
"""

import argparse
import collections
import os
import shlex
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
LISTS = ["dv/tim/tests.list", "dv/loop/tests.list", "dv/top/tests.list"]


def find_tests(names):
    found = {}
    for path in LISTS:
        with open(os.path.join(ROOT, path)) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    words = [word for word in shlex.split(line) if not word.startswith("@")]
                    if words[0] in names:
                        found[words[0]] = words
    missing = [name for name in names if name not in found]
    if missing:
        sys.exit(f"tim_trace: not in any test list: {' '.join(missing)}")
    return [found[name] for name in names]


def run(args):
    out = os.path.abspath(args.out)
    work = os.path.join(ROOT, "build", "tim_trace")
    os.makedirs(out, exist_ok=True)
    os.makedirs(work, exist_ok=True)
    lines = []
    for words in find_tests(args.tests):
        name, filelist, top, seed = words[:4]
        traced = os.path.join(work, os.path.basename(filelist).replace(".f", "") + "_" +
                              filelist.split("/")[1] + ".f")
        with open(traced, "w") as handle:
            handle.write(f"-f {filelist}\n-f dv/tim/trace.f\n")
        trace = os.path.join(out, name + ".trace")
        if os.path.exists(trace):
            os.remove(trace)
        option = "+FARROW_TRACE=" if top == "tb_farrow" else "+TIM_TRACE="
        lines.append(" ".join([name, os.path.relpath(traced, ROOT), top, seed] + words[4:] + [option + trace]))
    listing = os.path.join(work, "trace.list")
    with open(listing, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    cmd = [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--list", listing, "--sim", args.sim,
           "--jobs", str(args.jobs), "--build", os.path.join(work, "tests"), "--timeout", str(args.timeout)]
    return subprocess.call(cmd, cwd=ROOT)


def read_trace(path):
    with open(path) as handle:
        return handle.read().splitlines()


def compare(args):
    names = sorted(name for name in os.listdir(args.before) if name.endswith(".trace"))
    if not names:
        print(f"no traces in {args.before}")
        return 1
    failed = 0
    for name in names:
        other = os.path.join(args.after, name)
        before = read_trace(os.path.join(args.before, name))
        if not os.path.exists(other):
            print(f"{name}: MISSING after")
            failed += 1
            continue
        after = read_trace(other)
        kinds = collections.Counter(line.split()[1] for line in before if len(line.split()) > 1)
        summary = ", ".join(f"{kind} {count}" for kind, count in sorted(kinds.items()))
        if not before:
            print(f"{name}: EMPTY")
            failed += 1
        elif before == after:
            print(f"{name}: identical, {len(before)} lines ({summary})")
        else:
            first = next((i for i, (a, b) in enumerate(zip(before, after)) if a != b), min(len(before), len(after)))
            print(f"{name}: DIFFER at line {first + 1} of {len(before)}/{len(after)}")
            failed += 1
    print(f"{len(names) - failed} of {len(names)} traces identical")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = parser.add_subparsers(dest="command", required=True)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--out", required=True)
    run_parser.add_argument("--sim", default="verilator", choices=["sim", "verilator", "both"])
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--timeout", type=int, default=3600)
    run_parser.add_argument("tests", nargs="+")
    compare_parser = sub.add_parser("compare")
    compare_parser.add_argument("before")
    compare_parser.add_argument("after")
    args = parser.parse_args()
    return run(args) if args.command == "run" else compare(args)


if __name__ == "__main__":
    sys.exit(main())
