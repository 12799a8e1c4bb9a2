"""Build the model program with Verilator and run it in one of its modes."""

import fcntl
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.join(ROOT, "build", "theory")
SOURCES = os.path.join(ROOT, "dv", "theory", "model.f")


def sources():
    files = []
    with open(SOURCES) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("+"):
                files.append(os.path.join(ROOT, line))
    return files


def build():
    """Compile once; later calls reuse the binary while no source is newer."""
    os.makedirs(BUILD, exist_ok=True)
    binary = os.path.join(BUILD, "obj", "bdg_model_check")
    with open(os.path.join(BUILD, "lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        newest = max(os.path.getmtime(path) for path in sources() + [SOURCES] +
                     [os.path.join(ROOT, "dv", "common", name)
                      for name in os.listdir(os.path.join(ROOT, "dv", "common"))])
        if os.path.exists(binary) and os.path.getmtime(binary) > newest:
            return binary
        cmd = ["verilator", "--binary", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-f", SOURCES, "--top-module", "bdg_model_check", "--Mdir",
               os.path.join(BUILD, "obj"), "-o", "bdg_model_check", "-CFLAGS", "-O2", "-j", "2"]
        result = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
        if result.returncode != 0 or not os.path.exists(binary):
            sys.stdout.write(result.stdout.decode(errors="replace")[-4000:])
            raise RuntimeError("model program did not build")
    return binary


def run(mode, out_name, *plusargs):
    """Run one mode and return the path of its output file under build/theory."""
    binary = build()
    out = os.path.join(BUILD, out_name)
    cmd = [binary, f"+mode={mode}", f"+out={out}"] + list(plusargs)
    result = subprocess.run(cmd, cwd=BUILD, stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not os.path.exists(out):
        sys.stdout.write(result.stdout.decode(errors="replace")[-4000:])
        raise RuntimeError(f"model program failed in mode {mode}")
    return out
