#!/usr/bin/env python3
"""Build and run the C++ signal harness and reference model tools."""

import fcntl
import os
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
BUILD = ROOT / "build" / "model"
CXX = os.environ.get("CXX", "g++")
FLAGS = ["-O2", "-std=c++17", "-Wall", "-Wextra", "-I" + str(ROOT / "dv" / "harness"), "-I" + str(ROOT / "dv" / "model")]

HARNESS = ["dv/harness/sacq_signal.cpp"]
TRACK = ["dv/harness/sacq_track_signal.cpp"] + HARNESS
MODEL = ["dv/model/sacq_model.cpp"]
HEADERS = ["dv/harness/sacq_signal.h", "dv/harness/sacq_track_signal.h", "dv/model/sacq_model.h", "dv/py/sacq_tools.py"]

PROGRAMS = {
    "sacq_siggen": ["dv/harness/sacq_siggen.cpp"] + HARNESS,
    "sacq_model": ["dv/model/sacq_model_main.cpp"] + MODEL + HARNESS,
    "test_signal": ["dv/harness/test_signal.cpp"] + HARNESS,
    "test_model": ["dv/model/test_model.cpp", "dv/model/sacq_model_dpi.cpp"] + MODEL + HARNESS,
    "track_siggen": ["dv/harness/sacq_track_siggen.cpp"] + TRACK,
    "test_track_signal": ["dv/harness/test_track_signal.cpp"] + TRACK,
}


def build(name):
    """Compile one program into the build folder unless it is newer than its sources."""
    sources = [ROOT / path for path in PROGRAMS[name]]
    target = BUILD / name
    BUILD.mkdir(parents=True, exist_ok=True)
    # parallel tests build the same programs, so one builds while the others wait
    with open(BUILD / ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        inputs = sources + [ROOT / path for path in HEADERS]
        if target.exists() and all(target.stat().st_mtime >= path.stat().st_mtime for path in inputs):
            return target
        partial = target.with_name(name + ".partial")
        command = [CXX] + FLAGS + ["-o", str(partial)] + [str(path) for path in sources]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            sys.stderr.write(result.stderr)
            raise RuntimeError(f"build of {name} failed")
        partial.replace(target)
    return target


def run(name, arguments, **options):
    return subprocess.run([str(build(name))] + [str(a) for a in arguments], check=True, **options)


def main(argv):
    if len(argv) < 2 or argv[1] not in PROGRAMS:
        print("usage: sacq_tools.py {" + ",".join(PROGRAMS) + "} [arguments]", file=sys.stderr)
        return 2
    program = build(argv[1])
    return subprocess.run([str(program)] + argv[2:]).returncode


if __name__ == "__main__":
    sys.exit(main(sys.argv))
