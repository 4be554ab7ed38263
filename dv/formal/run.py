#!/usr/bin/env python3

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
FORMAL_DIR = ROOT / "dv" / "formal"
DONE_RE = re.compile(r"DONE \((\w+), rc=(\d+)\)")
KILL_GRACE_S = 5


def sections(text):
    parts = {}
    name = None
    for line in text.splitlines():
        match = re.match(r"^\[(\w+)\]\s*$", line)
        if match:
            name = match.group(1)
            parts[name] = []
        elif name is not None and line.strip():
            parts[name].append(line.strip())
    return parts


def option(lines, task, key):
    # a task line overrides a plain one
    value = None
    for line in lines:
        prefix, _, rest = line.partition(":")
        if rest and prefix.strip() == task and rest.split()[0] == key:
            return rest.split()[1]
        words = line.split()
        if ":" not in line and words and words[0] == key:
            value = words[1]
    return value


def read_jobs(names):
    jobs = []
    for path in sorted(FORMAL_DIR.glob("*.sby")):
        if names and path.stem not in names:
            continue
        parts = sections(path.read_text())
        tasks = parts.get("tasks") or [""]
        for task in tasks:
            mode = option(parts.get("options", []), task, "mode")
            depth = option(parts.get("options", []), task, "depth")
            engine = next((line.partition(":")[2].strip() if ":" in line else line
                           for line in parts.get("engines", [])
                           if ":" not in line or line.partition(":")[0].strip() == task), "?")
            jobs.append({"file": path, "task": task, "mode": mode, "depth": depth, "engine": engine})
    return jobs


def bound(job):
    if job["mode"] == "prove" and job["engine"].startswith("abc pdr"):
        return "unbounded"
    if job["mode"] == "prove":
        return f"k-induction, depth {job['depth'] or 20}"
    if job["mode"] == "cover":
        return f"cover, depth {job['depth'] or 20}"
    return f"bounded, depth {job['depth'] or 20}"


def run(job, out_dir, timeout):
    name = f"{job['file'].stem}_{job['task']}" if job["task"] else job["file"].stem
    command = ["sby", "-f", "-d", str(out_dir / name), str(job["file"].relative_to(ROOT))]
    if job["task"]:
        command.append(job["task"])
    log = out_dir / f"{name}.log"
    start = time.monotonic()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            process.wait(timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 15)
            try:
                process.wait(KILL_GRACE_S)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, 9)
                process.wait()
            return name, "TIMEOUT", time.monotonic() - start, log
    elapsed = time.monotonic() - start
    found = DONE_RE.findall(log.read_text(errors="replace"))
    status = found[-1][0] if found else "ERROR"
    if process.returncode != 0 and status == "PASS":
        status = "ERROR"
    return name, status, elapsed, log


def main(argv=None):
    parser = argparse.ArgumentParser(description="Run the SymbiYosys proofs of dv/formal.")
    parser.add_argument("names", nargs="*", help="only these .sby files, by stem")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "formal")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=900)
    args = parser.parse_args(argv)
    args.out = args.out.resolve()

    jobs = read_jobs(set(args.names))
    if not jobs:
        print("formal: no proof found")
        return 1
    args.out.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda job: (job, *run(job, args.out, args.timeout)), jobs))

    failed = 0
    for job, name, status, elapsed, log in results:
        print(f"{status:<8} {name:<22} {job['engine']:<16} {bound(job):<22} {elapsed:6.1f} s")
        if status != "PASS":
            failed += 1
            print(f"         log {log.relative_to(ROOT)}")
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
