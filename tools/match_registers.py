#!/usr/bin/env python3
"""Copy a netlist with its flip-flops renamed after another synthesis run.

Usage: match_registers.py OWN_LADDER HINT_LADDER NETLIST OUTPUT

Registers are paired by source name, or by the one name that is equal once
the instance prefixes (u_name.) are dropped. Only instance names change.
"""

import re
import sys

PREFIX = re.compile(r"^(u_\w+\.)+")
CELL = re.compile(r"^(\s*[A-Za-z_][\w$]*\s+)(\\\S+ |[A-Za-z_][\w$]*)(\s*\(.*)$")


def kept_registers(path):
    rows = {}
    with open(path) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if len(fields) >= 5 and fields[1] == "kept":
                rows[fields[0]] = fields[2]
    return rows


def main():
    if len(sys.argv) != 5:
        sys.exit(__doc__)
    own_ladder, hint_ladder, netlist, output = sys.argv[1:]
    own = kept_registers(own_ladder)
    hint = kept_registers(hint_ladder)
    if not own or not hint:
        sys.exit("match_registers: a ladder holds no kept register")

    by_stem = {}
    for source in own:
        by_stem.setdefault(PREFIX.sub("", source), []).append(source)

    rename = {}
    unmatched = 0
    for source, instance in hint.items():
        match = source if source in own else None
        if match is None:
            found = by_stem.get(PREFIX.sub("", source), [])
            match = found[0] if len(found) == 1 else None
        if match is None:
            unmatched += 1
        elif own[match] != instance:
            rename[own[match]] = instance

    with open(netlist) as handle:
        lines = handle.read().split("\n")
    renamed = 0
    for number, line in enumerate(lines):
        cell = CELL.match(line)
        if not cell:
            continue
        name = cell.group(2).strip().lstrip("\\")
        if name in rename:
            lines[number] = cell.group(1) + "\\" + rename[name] + " " + cell.group(3).lstrip()
            renamed += 1
    with open(output, "w") as handle:
        handle.write("\n".join(lines))

    print(f"match_registers: {len(hint)} registers of the hint run, {unmatched} without a partner, "
          f"{renamed} of {len(rename)} renames applied")
    if renamed != len(rename):
        sys.exit("match_registers: some instances to rename are not in the netlist")


if __name__ == "__main__":
    main()
