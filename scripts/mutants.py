#!/usr/bin/env python3
"""Draw one-line RTL faults and run each on a copy of the tree against its test.

These are deliberate test faults. They are applied only to copies under
build/mutants/, never to the design.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "result", "waiver"]
UNITS = ["ctl", "fe", "cap", "acq", "tim", "pll", "dmp", "llr", "ldp", "out", "dma"]

CONTROL_WORDS = re.compile(
    r"(rst|reset|state|valid|ready|ptr|pointer|count|full|empty|enable|start|done|last|first|owner|"
    r"busy|pending|stall|head|tail|issue|release|skip|idle|running|armed|req|ack|push|pop|open|close)",
    re.I)

# Operators, tried in this order on the drawn line; the first that applies is used
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" < ", " <= "),
    (" <= ", " < "),
    (" > ", " >= "),
    (" >= ", " > "),
    ("+ 1", "- 1"),
    ("- 1", "+ 1"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    (">>>", ">>"),
    ("<<<", "<<"),
    (">>", "<<"),
    ("<<", ">>"),
    ("!", ""),
]


def candidate_lines(unit):
    lines = []
    for folder, _, names in os.walk(os.path.join(ROOT, "rtl", unit)):
        for name in sorted(names):
            if not name.endswith(".sv") or name.endswith("_chk.sv") or name.endswith("_bind.sv"):
                continue
            path = os.path.relpath(os.path.join(folder, name), ROOT)
            with open(os.path.join(ROOT, path)) as handle:
                for number, text in enumerate(handle, 1):
                    code = text.split("//", 1)[0]
                    if not code.strip() or code.strip().startswith(("module", "import", "parameter", "localparam",
                                                                     "input", "output", "typedef", "`")):
                        continue
                    if mutate(code) is None or re.match(r"\s*for\s*\(", code):
                        continue
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    lines.append((path, number, kind))
    return lines


ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+)?[\w\[\]\.:+\-\s]+?\s(?:<=|=)\s)(.*)$")


def mutate(text):
    """Apply the first operator that fits; assignments change only on their right-hand side."""
    match = ASSIGNMENT.match(text)
    head, body = (match.group(1), match.group(2)) if match else ("", text)
    for old, new in OPERATORS:
        if old == "!":
            found = re.search(r"!(?!=)", body)
            if found:
                return head + body[:found.start()] + body[found.end():], old
            continue
        if old in body:
            return head + body.replace(old, new, 1), old
    return None


def shuf(items, seed):
    """Shuffle with the shuf command, seeded so the draw can be repeated."""
    data = "\n".join(items) + "\n"
    source = os.path.join(ROOT, "build", "mutants", "random_source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((str(seed) * 100000).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"], input=data.encode(),
                            stdout=subprocess.PIPE, check=True)
    return result.stdout.decode().split("\n")[:-1]


def unit_tests(unit):
    """Every test of the unit's own list."""
    path = os.path.join(ROOT, "dv", unit, "tests.list")
    names = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.split("#", 1)[0].split()
                if len(line) >= 4 and line[1].endswith(".f"):
                    names.append(line[0])
    return ",".join(names)


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test faults, one line each, applied only to copies of the tree\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    tests = dict(item.split("=", 1) for item in args.test)
    pools = {"control": [], "data": []}
    for unit in args.units:
        for path, number, kind in candidate_lines(unit):
            if (path, str(number)) not in taken:
                pools[kind].append(f"{unit}\t{path}\t{number}")
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for kind, count in (("control", args.count // 2), ("data", args.count - args.count // 2)):
        for entry in shuf(pools[kind], args.seed)[:count]:
            unit, path, number = entry.split("\t")
            with open(os.path.join(ROOT, path)) as handle:
                text = handle.read().split("\n")[int(number) - 1]
            new, _ = mutate(text.split("//", 1)[0])
            rows.append({"id": next_id, "unit": unit, "file": path, "line": number, "kind": kind,
                         "old": text.strip(), "new": new.strip() + text[len(text.split("//", 1)[0]):].rstrip(),
                         "test": tests.get(unit, unit_tests(unit)), "result": "not run", "waiver": ""})
            next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {os.path.relpath(TABLE, ROOT)}")


def locate(lines, row):
    """The drawn line, found again by its text if edits above it moved it."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def apply_copy(row):
    folder = os.path.join(ROOT, "build", "mutants", f"m{int(row['id']):03d}")
    if os.path.exists(folder):
        shutil.rmtree(folder)
    shutil.copytree(ROOT, folder, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return None, "line gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = locate(lines, row)
    if index is None:
        return None, "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return folder, ""


def run_row(row):
    folder, why = apply_copy(row)
    if folder is None:
        return row, why, ""
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                           "-f", "rtl/bdg_top.f", "--top-module", "bdg_top"],
                          cwd=folder, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    if lint.returncode != 0:
        shutil.rmtree(folder, ignore_errors=True)
        return row, "does not build", ""
    cmd = [sys.executable, os.path.join(folder, "dv", "run_tests.py"), "--sim", "sim", "--jobs", "2",
           "--build", os.path.join(folder, "build", "tests")]
    for name in row["test"].split(","):
        cmd += ["--test", name]
    result = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    text = result.stdout.decode(errors="replace")
    caught = [line.split()[1] for line in text.splitlines() if line.startswith("FAIL")]
    shutil.rmtree(folder, ignore_errors=True)
    if result.returncode != 0 or caught:
        return row, "killed", caught[0] if caught else ""
    return row, "survived", ""


def run(args):
    rows = read_table()
    selected = [row for row in rows if not args.unit or row["unit"] in args.unit]
    killed = survived = waived = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, caught in pool.map(run_row, selected):
            if outcome == "survived" and row.get("waiver"):
                outcome = "survived, waived"
                waived += 1
            elif outcome == "survived":
                survived += 1
            elif outcome == "killed":
                killed += 1
            row["result"] = outcome + (f" by {caught}" if caught else "")
            print(f"m{int(row['id']):>3} {row['unit']:4} {row['file']}:{row['line']} {row['result']}", flush=True)
    if args.record:
        write_table(rows)
    if waived > 2:
        print(f"{waived} waived survivors, at most 2 are allowed")
        survived += waived - 2
    print(f"{killed} passed, {survived} failed")
    return 0 if survived == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--units", nargs="+", default=UNITS)
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--test", action="append", default=[], help="unit=test[,test]")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--unit", action="append")
    run_parser.add_argument("--record", action="store_true")
    run_parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
