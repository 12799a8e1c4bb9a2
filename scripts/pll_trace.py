#!/usr/bin/env python3
"""Trace the carrier unit's outputs in its own tests and chosen top-level tests,
or compare two such trace folders line by line."""

import argparse
import concurrent.futures
import filecmp
import os
import shlex
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
DEFAULT_TOP_TESTS = ["top_smoke", "top_pm_n1", "top_pm_n8", "top_pm_chip_slip"]


def read_list(path):
    tests = {}
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            words = [word for word in shlex.split(line.split("#", 1)[0]) if not word.startswith("@")]
            if words:
                tests[words[0]] = words[1:]
    return tests


def last_line(path):
    # Read only the tail, because a statistical test leaves a trace of several GB
    with open(path, "rb") as handle:
        handle.seek(0, os.SEEK_END)
        handle.seek(max(0, handle.tell() - 4096))
        lines = handle.read().splitlines()
    return lines[-1] if lines else b""


def run_one(folder, name, words):
    filelist, top, seed = words[:3]
    plusargs = words[3:]
    combined = os.path.join(folder, f"{name}.f")
    with open(combined, "w") as handle:
        handle.write(f"-f {filelist}\n-f dv/pll/trace.f\n")
    trace = os.path.join(folder, f"{name}.trace")
    log = os.path.join(folder, f"{name}.log")
    hook = os.environ.get("BDG_SIM_HOOK", os.path.join(ROOT, "tools", "sim_run.sh"))
    cmd = [hook, folder, combined, top, seed] + plusargs + [f"+pll_trace={trace}"]
    with open(log, "w") as handle:
        code = subprocess.call(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    with open(log) as handle:
        passed = "TEST PASSED" in handle.read()
    ended = os.path.exists(trace) and last_line(trace).startswith(b"end ")
    ok = code == 0 and passed and ended
    return name, ok, f"exit {code}, {'passed' if passed else 'no pass line'}, {'trace ended' if ended else 'trace cut short'}"


def trace(args):
    folder = os.path.abspath(args.folder)
    os.makedirs(folder, exist_ok=True)
    selected = dict(read_list("dv/pll/tests.list"))
    top = read_list("dv/top/tests.list")
    for name in args.top_tests:
        if name not in top:
            sys.exit(f"no top-level test {name}")
        selected[name] = top[name]
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for name, ok, text in pool.map(lambda item: run_one(folder, *item), selected.items()):
            print(f"{'ok  ' if ok else 'FAIL'}  {name}: {text}")
            failed += not ok
    return 1 if failed else 0


def compare(args):
    names = sorted(n for n in os.listdir(args.before) if n.endswith(".trace"))
    if not names:
        print(f"no traces in {args.before}")
        return 1
    failed = 0
    for name in names:
        other = os.path.join(args.after, name)
        if not os.path.exists(other):
            print(f"MISSING  {name}")
            failed += 1
            continue
        with open(os.path.join(args.before, name)) as handle:
            lines = sum(1 for _ in handle)
        same = filecmp.cmp(os.path.join(args.before, name), other, shallow=False)
        print(f"{'same' if same else 'DIFFER'}  {name} ({lines} lines)")
        failed += not same
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    run = commands.add_parser("run", help="trace the tests into FOLDER")
    run.add_argument("folder")
    run.add_argument("--top-tests", nargs="*", default=DEFAULT_TOP_TESTS)
    run.add_argument("--jobs", type=int, default=2)
    diff = commands.add_parser("compare", help="compare the traces of two folders")
    diff.add_argument("before")
    diff.add_argument("after")
    args = parser.parse_args()
    return trace(args) if args.command == "run" else compare(args)


if __name__ == "__main__":
    sys.exit(main())
