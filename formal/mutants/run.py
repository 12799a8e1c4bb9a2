#!/usr/bin/env python3
"""Prove surviving mutants equivalent: apply each row to a copy and run its eqy or SymbiYosys job."""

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


def sby_job(job, folder):
    """Copy a SymbiYosys job with its [files] made absolute, except bare names of files written here."""
    out = []
    section = None
    with open(job) as handle:
        for line in handle.read().split("\n"):
            heading = re.match(r"^\[(\w+)\]", line)
            if heading:
                section = heading.group(1)
            elif section == "files" and line.strip():
                name = line.strip()
                if os.path.dirname(name) or not os.path.exists(os.path.join(folder, name)):
                    line = os.path.normpath(os.path.join(HERE, name))
            out.append(line)
    with open(os.path.join(folder, os.path.basename(job)), "w") as handle:
        handle.write("\n".join(out))


def prove(job, build, fault=None):
    """Run one job; returns equivalent, rejected (a counterexample) or a reason it did not finish."""
    number = int(re.search(r"m(\d+)\.(eqy|sby)$", job).group(1))
    row = next(row for row in mutants.read_table() if int(row["id"]) == number)
    old, new = fault if fault else (row["old"], row["new"])
    folder = os.path.join(build, f"m{number:03d}")
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.read().split("\n")
    if fault:
        hits = [place for place, text in enumerate(lines) if text.strip() == old]
        index = hits[0] if len(hits) == 1 else None
    else:
        index = mutants.locate(lines, row)
    if index is None:
        print(f"m{number:03d}: line gone")
        return "line gone"
    shutil.copy(os.path.join(ROOT, row["file"]), os.path.join(folder, "gold.sv"))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    if lines[index] == indent + new:
        print(f"m{number:03d}: the row leaves its line unchanged")
        return "line unchanged"
    lines[index] = indent + new
    text = "\n".join(lines)
    # A SymbiYosys miter holds both copies in one design, so the gate's modules get their own names
    if job.endswith(".sby"):
        text = re.sub(r"^(module\s+)(\w+)", r"\1\2_gate", text, flags=re.M)
    with open(os.path.join(folder, "gate.sv"), "w") as handle:
        handle.write(text)
    for harness in glob.glob(os.path.join(HERE, f"m{number:03d}_*.sv")):
        shutil.copy(harness, folder)

    if job.endswith(".sby"):
        sby_job(job, folder)
        command = ["sby", "-f", "-d", "work", os.path.basename(job)]
        verdict = "DONE (PASS"
        counterexample = "DONE (FAIL"
    else:
        shutil.copy(job, folder)
        # Every other source of the unit, so both sides elaborate the same way
        sources = []
        for name in ("rtl/common.f", f"rtl/{row['unit']}.f"):
            with open(os.path.join(ROOT, name)) as handle:
                sources += [word for word in handle.read().split()
                            if word.endswith(".sv") and word != row["file"]]
        with open(os.path.join(folder, "others.f"), "w") as handle:
            handle.write("\n".join(os.path.join(ROOT, word) for word in sources) + "\n")
        command = ["eqy", "-f", "-d", "work", os.path.basename(job)]
        verdict = "Successfully proved designs equivalent"
        counterexample = "not equivalent"
    result = subprocess.run(command, cwd=folder, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    text = result.stdout.decode(errors="replace")
    log = os.path.join(folder, command[0] + ".log")
    with open(log, "w") as handle:
        handle.write(text)
    if result.returncode == 0 and verdict in text:
        status = "equivalent"
    elif result.returncode == 2 and counterexample in text:
        status = "rejected"
    else:
        status = f"no verdict, exit code {result.returncode}"
    print(f"m{number:03d}: {status if status == 'equivalent' else 'not proved, ' + status} ({log})")
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal_mutants"))
    parser.add_argument("--fault", nargs=2, metavar=("OLD", "NEW"),
                        help="a control fault: this line change instead of the row's, which must not be proved")
    parser.add_argument("job", nargs="*", help="only these jobs (m019.eqy, m045.sby)")
    args = parser.parse_args()
    os.environ["TMPDIR"] = "/tmp"
    jobs = sorted(glob.glob(os.path.join(HERE, "m*.eqy")) + glob.glob(os.path.join(HERE, "m*.sby")))
    if args.job:
        jobs = [job for job in jobs if os.path.basename(job) in args.job]
    if args.fault and len(jobs) != 1:
        parser.error("--fault needs exactly one job")
    statuses = [prove(job, os.path.abspath(args.build), args.fault) for job in jobs]

    # A control fault passes only when the job finds a counterexample
    if args.fault:
        print(f"control fault {'rejected' if statuses == ['rejected'] else 'NOT REJECTED'}")
        return 0 if statuses == ["rejected"] else 1
    results = [status == "equivalent" for status in statuses]
    print(f"{sum(results)} passed, {len(results) - sum(results)} failed")
    return 0 if results and all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
