#!/usr/bin/env python3
"""Judge one simulation log as the test runner does: LOG EXIT_CODE."""

import importlib.util
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
spec = importlib.util.spec_from_file_location("run_tests", os.path.join(ROOT, "dv", "run_tests.py"))
run_tests = importlib.util.module_from_spec(spec)
spec.loader.exec_module(run_tests)


def main():
    log, code = sys.argv[1], int(sys.argv[2])
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = run_tests.PASS_RE.search(text)
    if code != 0:
        reason = f"exit code {code}"
    elif run_tests.FAIL_RE.search(text):
        reason = "failure message in the log"
    elif not passed or int(passed.group(1)) == 0:
        reason = "no TEST PASSED line with checks"
    else:
        print(f"{log}: PASS checks={passed.group(1)}")
        return 0
    print(f"{log}: FAIL ({reason})")
    return 1


if __name__ == "__main__":
    sys.exit(main())
