#!/usr/bin/env python3
"""Run each planted fault of faults.tsv against its proof on a copy; pass only if every proof fails.

These are deliberate test faults. Each is applied to a copy of one RTL file in
the build folder, never to the design.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
FORMAL = os.path.dirname(HERE)
ROOT = os.path.dirname(FORMAL)
TABLE = os.path.join(HERE, "faults.tsv")
FIELDS = ["name", "proof", "task", "file", "old", "new"]


def read_table():
    with open(TABLE) as handle:
        rows = [row for row in csv.DictReader((line for line in handle if not line.startswith("#")),
                                              delimiter="\t", quoting=csv.QUOTE_NONE)]
    for row in rows:
        if list(row) != FIELDS or None in row.values():
            raise SystemExit(f"faults.tsv: bad row {row}")
    return rows


def plant(row, folder):
    """Write the faulted copy of the row's file; None when the old text is not exactly one line."""
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.read().split("\n")
    hits = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if len(hits) != 1:
        return None
    index = hits[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path = os.path.join(folder, os.path.basename(row["file"]))
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return path, index + 1


def job_file(row, folder, faulted):
    """Copy the proof's .sby with absolute [files] paths and the faulted copy in place of its file."""
    proof = os.path.join(FORMAL, row["proof"])
    target = os.path.normpath(os.path.join(ROOT, row["file"]))
    replaced = False
    out = []
    section = None
    with open(os.path.join(proof, row["proof"] + ".sby")) as handle:
        for line in handle.read().split("\n"):
            heading = re.match(r"^\[(\w+)\]", line)
            if heading:
                section = heading.group(1)
            elif section == "files" and line.strip():
                path = os.path.normpath(os.path.join(proof, line.strip()))
                if path == target:
                    path = faulted
                    replaced = True
                line = path
            out.append(line)
    if not replaced:
        return None
    path = os.path.join(folder, row["proof"] + ".sby")
    with open(path, "w") as handle:
        handle.write("\n".join(out))
    return path


def run(row, build):
    folder = os.path.join(build, row["name"])
    subprocess.run(["rm", "-rf", folder], check=True)
    os.makedirs(folder)
    planted = plant(row, folder)
    if planted is None:
        return row["name"], False, "old text not found exactly once"
    faulted, line = planted
    job = job_file(row, folder, faulted)
    if job is None:
        return row["name"], False, f"{row['file']} is not a file of {row['proof']}"
    start = time.time()
    result = subprocess.run(["sby", "-f", job, "-d", os.path.join(folder, "run"), row["task"]], cwd=folder,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    text = result.stdout.decode(errors="replace")
    with open(os.path.join(folder, "sby.log"), "w") as handle:
        handle.write(text)
    seconds = time.time() - start
    caught = "DONE (FAIL" in text
    failed = re.findall(r"failed assertion \S+ at (\S+) step (\d+)", text)
    where = f", {failed[0][0]} at step {failed[0][1]}" if failed else ""
    status = re.findall(r"DONE \((\w+)", text)
    verdict = f"{row['file']}:{line}, proof {status[-1] if status else 'ERROR'}{where}, {seconds:.0f} s"
    return row["name"], caught, verdict


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal_faults"))
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("name", nargs="*", help="only these faults")
    args = parser.parse_args()
    os.environ["TMPDIR"] = "/tmp"
    rows = read_table()
    if args.name:
        rows = [row for row in rows if row["name"] in args.name]
        if len(rows) != len(args.name):
            raise SystemExit("faults: unknown name")
    build = os.path.abspath(args.build)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run(row, build), rows))
    for name, caught, verdict in results:
        print(f"{name}: {'caught' if caught else 'NOT CAUGHT'} ({verdict})")
    missed = sum(not caught for _, caught, _ in results)
    print(f"faults: {len(results) - missed} caught, {missed} not caught")
    return 0 if results and not missed else 1


if __name__ == "__main__":
    sys.exit(main())
