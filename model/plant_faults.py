#!/usr/bin/env python3
"""Plant deliberate test bugs in copies of ring_banks.m and check the model finds each."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

# Each fault is one exact text replacement in a copy of the model
FAULTS = [
    (
        "frameless_takes_bank",
        "a burst whose header names no codeword still fills a bank",
        "      cw_pending[b] := win[b].codewords;\n",
        "      cw_pending[b] := win[b].codewords;\n"
        "      if win[b].header & win[b].codewords = 0 then cw_pending[b] := 1; endif;\n",
    ),
    (
        "frameless_status_skipped",
        "the output unit writes no status record for a burst without frames",
        "    win[b].status := true;\n    out_next := out_next + 1;\n",
        "    if frames[b] > 0 | !win[b].header then\n"
        "      win[b].status := true;\n"
        "      out_next := out_next + 1;\n"
        "    endif;\n",
    ),
    (
        "done_id_ignored",
        "the ring stops the running replay on burst done for any burst id",
        "  if replaying & rp_cur = b then\n",
        "  if replaying then\n    b := rp_cur;\n",
    ),
    (
        "frameless_moves_fill_pointer",
        "the LLR unit steps its fill pointer for a burst without codewords",
        "    if cw_pending[b] > 0 then llr_phase := 1; else llr_phase := 2; endif;\n",
        "    if cw_pending[b] > 0 then\n"
        "      llr_phase := 1;\n"
        "    else\n"
        "      llr_phase := 2;\n"
        "      fill_ptr := (fill_ptr + 1) % NBANK;\n"
        "    endif;\n",
    ),
    (
        "end_keeps_window",
        "the ring does not release the window when the burst ends",
        "  set_release(last);\n  push(I_END, b, 0);\n",
        "  push(I_END, b, 0);\n",
    ),
]


def plant(source, old, new):
    if source.count(old) != 1:
        raise ValueError(f"pattern found {source.count(old)} times, expected once")
    return source.replace(old, new)


def run_fault(model, build, name, old, new, threads, limit):
    path = build / f"{name}.m"
    path.write_text(plant(model, old, new))
    binary = build / name
    subprocess.run(["rumur", str(path), "--threads", str(threads), "--output", f"{binary}.c"],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["cc", "-O2", "-mcx16", "-o", str(binary), f"{binary}.c", "-lpthread"], check=True)
    log = build / f"{name}.log"
    try:
        with open(log, "w") as out:
            status = subprocess.run([str(binary)], stdout=out, stderr=subprocess.STDOUT,
                                    timeout=limit).returncode
    except subprocess.TimeoutExpired:
        return "time-out", None, None
    text = log.read_text()
    found = re.search(r"error trace for the error:\s*\n\s*\n\s*(.+)", text)
    states = re.search(r"(\d+) states, (\d+) rules fired in (\d+)s", text)
    if status != 0 and found and "error(s) found" in text:
        return "found", found.group(1).strip(), states.groups() if states else None
    return "missed", None, states.groups() if states else None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", default=Path(__file__).with_name("ring_banks.m"), type=Path)
    parser.add_argument("--build", default=Path(__file__).resolve().parent.parent / "build" / "model" / "faults",
                        type=Path)
    parser.add_argument("--threads", default=2, type=int)
    parser.add_argument("--limit", default=300, type=int, help="seconds per checker run")
    parser.add_argument("--only", help="run this fault alone")
    args = parser.parse_args()

    args.build.mkdir(parents=True, exist_ok=True)
    model = args.model.read_text()
    missed = 0
    for name, meaning, old, new in FAULTS:
        if args.only and name != args.only:
            continue
        result, message, states = run_fault(model, args.build, name, old, new, args.threads, args.limit)
        figures = f"{states[0]} states, {states[2]} s" if states else "no state count"
        print(f"{name}: {result} ({meaning}); {message or '-'}; {figures}", flush=True)
        if result != "found":
            missed += 1
    sys.exit(1 if missed else 0)


if __name__ == "__main__":
    main()
