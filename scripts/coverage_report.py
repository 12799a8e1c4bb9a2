#!/usr/bin/env python3
"""Line and branch coverage of the RTL from Verilator's merged coverage data."""

import argparse
import collections
import fnmatch
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def read_exclusions(path):
    rules = []
    if os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                where, _, reason = line.partition(" ")
                if not reason.strip():
                    sys.exit(f"{path}:{number}: an exclusion needs a reason")
                pattern, _, span = where.partition(":")
                first, _, last = span.partition("-")
                rules.append((pattern, int(first) if first else 0, int(last or first or 10**9)))
    return rules


def excluded(rules, path, line):
    return any(fnmatch.fnmatch(path, pattern) and first <= line <= last for pattern, first, last in rules)


def read_cover_points(list_path):
    """Hits of every covergroup bin, summed over the coverage data files named in list_path."""
    hits = collections.defaultdict(int)
    with open(list_path) as handle:
        paths = [line.strip() for line in handle if line.strip()]
    for path in paths:
        with open(path, encoding="latin-1") as handle:
            for text in handle:
                if not text.startswith("C '"):
                    continue
                body, _, count = text.rstrip("\n").rpartition("' ")
                fields = dict(item.partition("\x02")[::2] for item in body[3:].split("\x01") if item)
                if fields.get("t") == "covergroup":
                    hits[fields["h"]] += int(count)
    return paths, hits


def declared_covergroups():
    names = set()
    for base, _, files in os.walk(os.path.join(ROOT, "dv")):
        for name in files:
            if name.endswith((".sv", ".svh")):
                with open(os.path.join(base, name)) as handle:
                    names.update(re.findall(r"^\s*covergroup\s+(\w+)", handle.read(), re.M))
    return names


def check_cover_points(list_path, known_path):
    """Every bin hit, or listed as cover.<group>.<point>.<bin> in the known issues with a reason."""
    known = {}
    with open(known_path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("cover."):
                name, _, reason = line.partition(" ")
                known[name[len("cover."):]] = reason.strip()
    paths, hits = read_cover_points(list_path)
    failed = False
    if not paths:
        print("cover points: no coverage data files")
        return False
    groups = {name.split(".")[0] for name in hits}
    for group in sorted(declared_covergroups() - groups):
        print(f"cover points: covergroup {group} has no data in any coverage file")
        failed = True
    missed = known_missed = 0
    for name in sorted(hits):
        if hits[name]:
            if name in known:
                print(f"note: cover point {name} is hit ({hits[name]}) but listed as a known issue")
            continue
        if name in known:
            known_missed += 1
            print(f"KNOWN cover point {name} not hit: {known[name]}")
        else:
            missed += 1
            print(f"MISS  cover point {name} not hit")
    for name in sorted(set(known) - set(hits)):
        print(f"cover points: known issue cover.{name} names no cover point")
        failed = True
    print(f"cover points: {len(hits) - missed - known_missed} of {len(hits)} hit, "
          f"{known_missed} not hit as listed known issues, {missed} missed, from {len(paths)} data files")
    return not failed and missed == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("info")
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage_exclusions.list"))
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--cover-data", help="file naming the coverage data files whose cover points are checked")
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_issues.list"))
    args = parser.parse_args()
    rules = read_exclusions(args.exclusions)

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    source = None
    with open(args.info) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                source = os.path.relpath(os.path.join(ROOT, text[3:]), ROOT)
            elif text.startswith("DA:") and source:
                number, hits = text[3:].split(",")[:2]
                key = int(number)
                lines[source][key] = max(lines[source].get(key, 0), int(hits))
            elif text.startswith("BRDA:") and source:
                number, block, branch, taken = text[5:].split(",")
                key = (int(number), block, branch)
                count = 0 if taken == "-" else int(taken)
                branches[source][key] = max(branches[source].get(key, 0), count)

    def unit_of(path):
        parts = path.split(os.sep)
        if len(parts) < 3 or parts[0] != "rtl" or path.endswith(("_chk.sv", "_bind.sv")):
            return None
        return parts[1]

    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    for path in sorted(set(lines) | set(branches)):
        unit = unit_of(path)
        if unit is None:
            continue
        for number, hits in lines[path].items():
            if not excluded(rules, path, number):
                totals[unit][0] += 1
                totals[unit][1] += hits > 0
        for (number, _, _), taken in branches[path].items():
            if not excluded(rules, path, number):
                totals[unit][2] += 1
                totals[unit][3] += taken > 0

    if not totals:
        print("no RTL coverage data found")
        return 1
    grand = [sum(values[i] for values in totals.values()) for i in range(4)]
    print(f"{'unit':8} {'lines':>16} {'branches':>16}")
    for unit in sorted(totals):
        line_total, line_hit, branch_total, branch_hit = totals[unit]
        print(f"{unit:8} {line_hit:6}/{line_total:<6} {100.0 * line_hit / max(line_total, 1):5.1f}% "
              f"{branch_hit:6}/{branch_total:<6} {100.0 * branch_hit / max(branch_total, 1):5.1f}%")
    line_pct = 100.0 * grand[1] / max(grand[0], 1)
    branch_pct = 100.0 * grand[3] / max(grand[2], 1)
    print(f"{'all':8} {grand[1]:6}/{grand[0]:<6} {line_pct:5.1f}% {grand[3]:6}/{grand[2]:<6} {branch_pct:5.1f}%")
    met = line_pct >= args.goal and branch_pct >= args.goal
    print(f"coverage goal {args.goal:.0f}% of lines and branches: {'met' if met else 'not met'}")
    if args.cover_data:
        met = check_cover_points(args.cover_data, args.known) and met
    else:
        print("cover points: not checked (no --cover-data)")
        met = False
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
