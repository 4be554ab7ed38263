#!/usr/bin/env python3

import argparse
import fnmatch
import os
import re
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
NAME_RE = re.compile(r"^[A-Za-z0-9][A-Za-z0-9_.-]*$")
KNOWN_RE = re.compile(r"test:([A-Za-z0-9][A-Za-z0-9_.-]*)")
TAIL_LINES = 30
KILL_GRACE_S = 5
RESULTS = "results.txt"

# a nested make must not join the jobserver of the make that started us
MAKE_VARIABLES = ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")


class ListError(Exception):
    pass


class Test:
    def __init__(self, name, timeout, command, line):
        self.name = name
        self.timeout = timeout
        self.command = command
        self.line = line


def read_tests(path):
    tests = []
    seen = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 2)
        if len(words) < 3:
            raise ListError(f"{path}:{number}: expected NAME TIMEOUT COMMAND")
        name, timeout, command = words
        if not NAME_RE.match(name):
            raise ListError(f"{path}:{number}: bad test name '{name}'")
        if name in seen:
            raise ListError(f"{path}:{number}: test '{name}' is already declared on line {seen[name]}")
        try:
            seconds = float(timeout)
        except ValueError:
            seconds = 0.0
        if seconds <= 0:
            raise ListError(f"{path}:{number}: time-out '{timeout}' is not a positive number of seconds")
        seen[name] = number
        tests.append(Test(name, seconds, command, number))
    return tests


def read_known(path):
    if not path.exists():
        raise ListError(f"{path}: missing")
    return set(KNOWN_RE.findall(path.read_text()))


def log_tail(path, count=TAIL_LINES):
    try:
        lines = path.read_text(errors="replace").splitlines()
    except OSError as error:
        return [f"(log unreadable: {error})"]
    return lines[-count:]


def stop_group(process):
    try:
        os.killpg(process.pid, signal.SIGTERM)
    except ProcessLookupError:
        return
    try:
        process.wait(KILL_GRACE_S)
    except subprocess.TimeoutExpired:
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
        process.wait()


class Runner:
    def __init__(self, log_dir, known, coverage_dir):
        self.log_dir = log_dir
        self.known = known
        self.coverage_dir = coverage_dir
        self.lock = threading.Lock()
        self.running = set()
        self.cancelled = False

    def run(self, test):
        log_path = self.log_dir / f"{test.name}.log"
        env = {key: value for key, value in os.environ.items() if key not in MAKE_VARIABLES}
        env["TEST_NAME"] = test.name
        env["TEST_LOG"] = str(log_path)
        # tests run side by side, and a simulator on one thread spends the least CPU time
        env["SIM_THREADS"] = "1"
        if self.coverage_dir:
            env["COVERAGE"] = "1"
            env["COVERAGE_DIR"] = str(self.coverage_dir)
        start = time.monotonic()
        with open(log_path, "w") as log:
            log.write(f"# {test.name}: {test.command}\n")
            log.flush()
            with self.lock:
                if self.cancelled:
                    return test, "cancelled", None, 0.0
                process = subprocess.Popen(
                    test.command, shell=True, executable="/bin/bash", cwd=ROOT, env=env,
                    stdin=subprocess.DEVNULL, stdout=log, stderr=subprocess.STDOUT,
                    start_new_session=True)
                self.running.add(process)
            try:
                code = process.wait(test.timeout)
                timed_out = False
            except subprocess.TimeoutExpired:
                stop_group(process)
                code = None
                timed_out = True
            finally:
                with self.lock:
                    self.running.discard(process)
        elapsed = time.monotonic() - start
        if timed_out:
            return test, "timeout", None, elapsed
        return test, ("pass" if code == 0 else "fail"), code, elapsed

    def cancel(self):
        with self.lock:
            self.cancelled = True
            processes = list(self.running)
        for process in processes:
            stop_group(process)


def report(test, outcome, code, elapsed, known, log_path):
    listed = test.name in known
    if outcome == "pass":
        note = " (listed as a known issue but passed: remove it from the list)" if listed else ""
        print(f"PASS        {test.name} ({elapsed:.1f} s){note}", flush=True)
        return "passed"
    if outcome == "timeout":
        what = f"timed out after {test.timeout:g} s"
    else:
        what = f"exit {code}, {elapsed:.1f} s"
    if listed:
        print(f"KNOWN-FAIL  {test.name} ({what})", flush=True)
        return "known"
    label = "TIMEOUT" if outcome == "timeout" else "FAIL"
    print(f"{label:<11} {test.name} ({what}), log {log_path}", flush=True)
    for line in log_tail(log_path):
        print(f"    | {line}")
    sys.stdout.flush()
    return "failed"


def run_all(tests, known, jobs, log_dir, coverage_dir):
    log_dir.mkdir(parents=True, exist_ok=True)
    results_path = log_dir / RESULTS
    results_path.unlink(missing_ok=True)
    if coverage_dir:
        data_dir = coverage_dir / "data"
        data_dir.mkdir(parents=True, exist_ok=True)
        for stale in data_dir.glob("*.dat"):
            stale.unlink()
    runner = Runner(log_dir, known, coverage_dir)
    counts = {"passed": 0, "failed": 0, "known": 0}
    known_failures = []
    verdicts = []
    # the time-out stands for a test's length, so the longest start first and none is left alone at the end
    ordered = sorted(tests, key=lambda test: -test.timeout)
    executor = ThreadPoolExecutor(max_workers=jobs)
    try:
        futures = [executor.submit(runner.run, test) for test in ordered]
        for future in as_completed(futures):
            test, outcome, code, elapsed = future.result()
            if outcome == "cancelled":
                continue
            kind = report(test, outcome, code, elapsed, known, log_dir / f"{test.name}.log")
            counts[kind] += 1
            verdicts.append(f"{test.name} {kind} {elapsed:.1f}")
            if kind == "known":
                known_failures.append(test.name)
    except KeyboardInterrupt:
        runner.cancel()
        executor.shutdown(wait=True, cancel_futures=True)
        print("interrupted", flush=True)
        raise
    executor.shutdown(wait=True)
    results_path.write_text("".join(f"{line}\n" for line in sorted(verdicts)))
    return counts, sorted(known_failures)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Run the test list.")
    parser.add_argument("names", nargs="*", help="run only these tests (shell patterns allowed)")
    parser.add_argument("--list", type=Path, default=ROOT / "dv" / "tests.list")
    parser.add_argument("--known", type=Path, default=ROOT / "doc" / "known_issues.rst")
    parser.add_argument("--logs", type=Path, default=ROOT / "build" / "tests")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--coverage", type=Path, metavar="DIR",
                        help="build the Verilator tests with coverage and write their data to DIR/data")
    args = parser.parse_args(argv)

    try:
        tests = read_tests(args.list)
        known = read_known(args.known)
    except (ListError, OSError) as error:
        print(f"error: {error}", flush=True)
        print("0 passed, 0 failed")
        return 2

    declared = {t.name for t in tests}
    if args.names:
        chosen = [t for t in tests if any(fnmatch.fnmatchcase(t.name, p) for p in args.names)]
        missing = [p for p in args.names if not any(fnmatch.fnmatchcase(t.name, p) for t in tests)]
        if missing:
            print(f"error: no test matches {' '.join(missing)}", flush=True)
            print("0 passed, 0 failed")
            return 2
        tests = chosen

    for name in sorted(known - declared):
        print(f"note: the known issues name test:{name}, which the test list lacks")

    jobs = max(1, args.jobs)
    coverage_dir = args.coverage.resolve() if args.coverage else None
    counts, known_failures = run_all(tests, known, jobs, args.logs, coverage_dir)
    ran = counts["passed"] + counts["failed"] + counts["known"]
    if known_failures:
        print(f"{len(known_failures)} known failures: {' '.join(known_failures)}")
    if ran == 0:
        print("no test ran")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 0 if ran and counts["failed"] == 0 else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except KeyboardInterrupt:
        sys.exit(130)
