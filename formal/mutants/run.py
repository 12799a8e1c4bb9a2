#!/usr/bin/env python3
"""Prove surviving mutants equivalent: apply each row to a copy and run its eqy job."""

import argparse
import glob
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
import mutants  # noqa: E402


def prove(job, build):
    number = int(re.search(r"m(\d+)\.eqy$", job).group(1))
    row = next(row for row in mutants.read_table() if int(row["id"]) == number)
    folder = os.path.join(build, f"m{number:03d}")
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.read().split("\n")
    index = mutants.locate(lines, row)
    if index is None:
        print(f"m{number:03d}: line gone")
        return False
    shutil.copy(os.path.join(ROOT, row["file"]), os.path.join(folder, "gold.sv"))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    if lines[index] == indent + row["new"]:
        print(f"m{number:03d}: the row leaves its line unchanged")
        return False
    lines[index] = indent + row["new"]
    with open(os.path.join(folder, "gate.sv"), "w") as handle:
        handle.write("\n".join(lines))
    shutil.copy(job, folder)
    for harness in glob.glob(os.path.join(HERE, f"m{number:03d}_*.sv")):
        shutil.copy(harness, folder)

    # Every other source of the unit, so both sides elaborate the same way
    sources = []
    for name in ("rtl/common.f", f"rtl/{row['unit']}.f"):
        with open(os.path.join(ROOT, name)) as handle:
            sources += [word for word in handle.read().split() if word.endswith(".sv") and word != row["file"]]
    with open(os.path.join(folder, "others.f"), "w") as handle:
        handle.write("\n".join(os.path.join(ROOT, word) for word in sources) + "\n")
    result = subprocess.run(["eqy", "-f", "-d", "work", os.path.basename(job)], cwd=folder,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    text = result.stdout.decode(errors="replace")
    with open(os.path.join(folder, "eqy.log"), "w") as handle:
        handle.write(text)
    passed = result.returncode == 0 and "Successfully proved designs equivalent" in text
    print(f"m{number:03d}: {'equivalent' if passed else 'not proved'} ({os.path.join(folder, 'eqy.log')})")
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal_mutants"))
    parser.add_argument("job", nargs="*", help="only these jobs (m019.eqy)")
    args = parser.parse_args()
    os.environ["TMPDIR"] = "/tmp"
    jobs = sorted(glob.glob(os.path.join(HERE, "m*.eqy")))
    if args.job:
        jobs = [job for job in jobs if os.path.basename(job) in args.job]
    results = [prove(job, os.path.abspath(args.build)) for job in jobs]
    print(f"{sum(results)} passed, {len(results) - sum(results)} failed")
    return 0 if results and all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
