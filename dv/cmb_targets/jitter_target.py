#!/usr/bin/env python3
"""Combiner loop jitter target: theta's RMS error at block ends against the linear prediction.

Runs the jitter case of the target harness (the combiner and its two front ends) through the
test runner, under the simulator unless --simulator says otherwise. The run writes theta's error
at every block end of the measured window, with the sub-block SNR it measured on the front ends'
outputs, and dv/theory/cmb_loop_jitter.py checks the errors against its prediction.
"""

import argparse
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import run_tests  # noqa: E402

NAME = "cmb_jitter_target"
SEED = 71
PLUSARGS = [f"+seed={SEED}", "+case=jitter", "+esn0_a=-3", "+esn0_b=-3", "+ks_log2=8", "+kb_log2=1",
            "+phase_bn=0.1", "+freq_gain=0.05", "+symbols=200000", "+watchdog=12000000",
            "+verilator+error+limit+1000"]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--simulator", default="sim", choices=run_tests.SIMULATORS)
    args = parser.parse_args()

    # A Verilator run shares the coverage model that make test builds
    run_tests.COVERAGE = True
    build = os.path.join(ROOT, "build", "tests")
    folder = os.path.join(build, args.simulator, NAME)
    os.makedirs(folder, exist_ok=True)
    errors = os.path.join(folder, "theta_errors.txt")
    if os.path.exists(errors):
        os.remove(errors)
    test = run_tests.Test([NAME, "dv/cmb_targets/tb.f", "tb_cmb_targets", str(SEED)] + PLUSARGS +
                          [f"+jitter_out={errors}"], "dv/cmb_targets/jitter_target.py")
    ok, why, _, _, log = run_tests.run_one(test, args.simulator, build, 900)
    print(f"jitter run under {args.simulator}: {why}, log {os.path.relpath(log, ROOT)}")
    with open(log, errors="replace") as handle:
        for line in handle:
            if line.startswith(("trial", "jitter", "TEST")):
                print(line.rstrip())
    if not ok or not os.path.exists(errors):
        print("0 passed, 1 failed")
        return 1

    check = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "theory", "cmb_loop_jitter.py"),
                            "--measured", errors], stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    print(check.stdout.decode(errors="replace"), end="")
    return check.returncode


if __name__ == "__main__":
    sys.exit(main())
