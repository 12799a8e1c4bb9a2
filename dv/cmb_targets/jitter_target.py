#!/usr/bin/env python3
"""Combiner loop jitter target: theta's RMS error at block ends against the linear prediction.

Runs the jitter case of the target harness (the combiner and its two front ends) under
Verilator, which writes theta's error at every block end of the measured window and the
sub-block SNR it measured on the front ends' outputs, then checks the errors with
dv/theory/cmb_loop_jitter.py. The model is the one make test builds, shared through the
runner's build folder.
"""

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
    run_tests.COVERAGE = True
    build = os.path.join(ROOT, "build", "tests")
    test = run_tests.Test([NAME, "dv/cmb_targets/tb.f", "tb_cmb_targets", str(SEED)] + PLUSARGS,
                          "dv/cmb_targets/jitter_target.py")
    binary, code, text = run_tests.verilator_build(test, build, 900)
    if code != 0:
        print(text[-4000:])
        print("Verilator build failed")
        print("0 passed, 1 failed")
        return 1

    folder = os.path.join(build, "command", NAME, "run")
    os.makedirs(folder, exist_ok=True)
    errors = os.path.join(folder, "theta_errors.txt")
    if os.path.exists(errors):
        os.remove(errors)
    cmd = [binary, f"+verilator+seed+{SEED}", "+verilator+rand+reset+2", f"+jitter_out={errors}",
           f"+verilator+coverage+file+{os.path.join(folder, 'coverage.dat')}"] + PLUSARGS
    result = subprocess.run(cmd, cwd=folder, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    log = result.stdout.decode(errors="replace")
    with open(os.path.join(folder, "sim.log"), "w") as handle:
        handle.write(log)
    print("\n".join(line for line in log.splitlines() if not line.startswith("-")))
    ok, why = run_tests.judge(result.returncode, log)
    if not ok or not os.path.exists(errors):
        print(f"the jitter run failed: {why}")
        print("0 passed, 1 failed")
        return 1

    check = subprocess.run([sys.executable, os.path.join(ROOT, "dv", "theory", "cmb_loop_jitter.py"),
                            "--measured", errors], stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    print(check.stdout.decode(errors="replace"), end="")
    return check.returncode


if __name__ == "__main__":
    sys.exit(main())
