#!/usr/bin/env python3
"""Pass or fail one routed unit of make pnr on wiring, router violations and slack."""

import argparse
import json
import pathlib
import re
import sys


def route_violations(log_dir, failures):
    path = log_dir / "5_2_route.json"
    if not path.is_file():
        failures.append(f"{path} is missing")
        return None
    metrics = json.loads(path.read_text())
    count = metrics.get("detailedroute__route__drc_errors")
    if count is None:
        failures.append(f"{path} has no router violation count")
        return None
    if count != 0:
        failures.append(f"{count} router violations")
    return count


def unrouted_nets(def_path, failures):
    # A signal net with two or more connections must carry wires
    if not def_path.is_file():
        failures.append(f"{def_path} is missing")
        return None
    text = def_path.read_text()
    section = re.search(r"^NETS \d+ ;(.*?)^END NETS", text, re.S | re.M)
    if section is None:
        failures.append(f"{def_path} has no NETS section")
        return None
    unrouted = []
    for entry in section.group(1).split(";"):
        entry = entry.strip()
        if not entry.startswith("-"):
            continue
        name = entry.split()[1]
        if re.search(r"\+ USE (POWER|GROUND)", entry):
            continue
        connections = len(re.findall(r"\(\s*\S+\s+\S+\s*\)", entry.split("+")[0]))
        if connections >= 2 and "ROUTED" not in entry:
            unrouted.append(name)
    if unrouted:
        failures.append(f"{len(unrouted)} unrouted nets, such as {unrouted[0]}")
    return len(unrouted)


def corner_slacks(timing_logs, failures):
    slacks = {}
    totals = {}
    for log in timing_logs:
        for line in pathlib.Path(log).read_text().splitlines():
            match = re.match(r"corner (\w+) (setup|hold) (total )?(\S+)$", line)
            if match:
                found = totals if match.group(3) else slacks
                found[(match.group(1), match.group(2))] = float(match.group(4))
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            slack = slacks.get((corner, check))
            if slack is None:
                failures.append(f"no {check} slack at {corner}")
            elif slack < 0:
                failures.append(f"{check} slack {slack:.1f} ps at {corner}")
            if (corner, check) not in totals:
                failures.append(f"no total negative {check} slack at {corner}")
    return slacks, totals


def layout_size(log_dir, failures):
    path = log_dir / "6_report.json"
    if not path.is_file():
        return {}
    metrics = json.loads(path.read_text())
    size = {}
    for name, key in (
        ("cells", "finish__design__instance__count__stdcell"),
        ("fill", "finish__design__instance__count__class:fill_cell"),
        ("macros", "finish__design__instance__count__macros"),
        ("die area", "finish__design__die__area"),
    ):
        if key not in metrics:
            failures.append(f"{path} has no {key}")
        else:
            size[name] = metrics[key]
    return size


def flow_slacks(log_dir, failures):
    path = log_dir / "6_report.json"
    if not path.is_file():
        failures.append(f"{path} is missing")
        return {}
    metrics = json.loads(path.read_text())
    slacks = {}
    for check in ("setup", "hold"):
        slack = metrics.get(f"finish__timing__{check}__ws")
        if slack is None:
            failures.append(f"{path} has no {check} slack")
            continue
        slacks[check] = float(slack)
        if slacks[check] < 0:
            failures.append(f"flow report: {check} slack {slack:.1f} ps")
    return slacks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, type=pathlib.Path)
    parser.add_argument("--design", required=True)
    parser.add_argument("timing_logs", nargs="+")
    args = parser.parse_args()

    log_dir = args.work / "logs" / "asap7" / args.design / "base"
    result_dir = args.work / "results" / "asap7" / args.design / "base"
    failures = []

    violations = route_violations(log_dir, failures)
    unrouted = unrouted_nets(result_dir / "6_final.def", failures)
    slacks, totals = corner_slacks(args.timing_logs, failures)
    flow = flow_slacks(log_dir, failures)
    size = layout_size(log_dir, failures)

    if size:
        print(f"{args.design}: " + ", ".join(f"{name} {value:g}" for name, value in size.items()))
    print(f"{args.design}: router violations {violations}, unrouted nets {unrouted}")
    for (corner, check), slack in sorted(slacks.items()):
        total = totals.get((corner, check))
        total_text = "missing" if total is None else f"{total:.1f} ps"
        print(f"{args.design}: {check} slack at {corner} {slack:.1f} ps, total negative {total_text}")
    for check, slack in flow.items():
        print(f"{args.design}: flow report worst {check} slack {slack:.1f} ps")
    for failure in failures:
        print(f"{args.design}: FAIL {failure}")
    print(f"{args.design}: LAYOUT {'FAILED' if failures else 'PASSED'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
