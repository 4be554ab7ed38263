#!/usr/bin/env python3

import argparse
import json
import re
import sys
from pathlib import Path

TAIL_LINES = 40


def main():
    parser = argparse.ArgumentParser(description="Judge one tool run by its exit status, log, record and reports.")
    parser.add_argument("--step", required=True, help="name printed in the verdict")
    parser.add_argument("--status", type=int, required=True, help="exit status of the tool")
    parser.add_argument("--log", type=Path, required=True)
    parser.add_argument("--fail", action="append", default=[], help="regular expression of a log line that fails")
    parser.add_argument("--allow", action="append", default=[], help="regular expression of a failing line that is waived")
    parser.add_argument("--record", type=Path, help="JSON run record that must end in pass")
    parser.add_argument("--exists", type=Path, action="append", default=[], help="report that must exist")
    parser.add_argument("--empty", type=Path, action="append", default=[], help="report that must exist and be empty")
    parser.add_argument("--slack", type=Path, help="file of 'clock slack' lines, none of them negative")
    args = parser.parse_args()

    problems = []
    if args.status != 0:
        problems.append(f"exit status {args.status}")

    log_lines = []
    hits = []
    if not args.log.is_file():
        problems.append(f"no log {args.log}")
    else:
        log_lines = args.log.read_text(errors="replace").splitlines()
        patterns = [re.compile(p) for p in args.fail]
        waived = [re.compile(p) for p in args.allow]
        hits = [line for line in log_lines
                if any(p.search(line) for p in patterns) and not any(w.search(line) for w in waived)]
        if hits:
            problems.append(f"{len(hits)} log lines match a failure pattern")

    if args.record:
        problems += check_record(args.record, args.status)

    for path in args.exists:
        if not path.is_file():
            problems.append(f"missing report {path}")
    for path in args.empty:
        if not path.is_file():
            problems.append(f"missing report {path}")
        elif path.stat().st_size:
            problems.append(f"{path} is not empty")

    slack_lines = []
    if args.slack:
        slack_problems, slack_lines = check_slack(args.slack)
        problems += slack_problems

    for line in slack_lines:
        print(f"{args.step}: {line}")
    if problems:
        print(f"{args.step}: FAIL ({'; '.join(problems)})")
        if hits:
            print(f"{args.step}: failing lines of {args.log}:")
            for line in hits[:TAIL_LINES]:
                print(f"    | {line}")
        elif log_lines:
            print(f"{args.step}: last lines of {args.log}:")
            for line in log_lines[-TAIL_LINES:]:
                print(f"    | {line}")
        for path in args.empty:
            if path.is_file() and path.stat().st_size:
                print(f"{args.step}: {path}:")
                for line in path.read_text(errors="replace").splitlines()[:TAIL_LINES]:
                    print(f"    | {line}")
        return 1
    print(f"{args.step}: pass")
    return 0


def check_record(path, status):
    if not path.is_file():
        return [f"missing run record {path}"]
    try:
        record = json.loads(path.read_text())
    except (OSError, ValueError) as error:
        return [f"unreadable run record {path}: {error}"]
    problems = []
    if record.get("exit_code") != status:
        problems.append(f"run record exit code {record.get('exit_code')} differs from the status {status}")
    if record.get("end") != "pass":
        problems.append(f"run record ends in {record.get('end')}")
    counts = record.get("counts", {})
    if counts.get("errors", 1) != 0:
        problems.append(f"run record counts {counts.get('errors')} errors")
    for reason in record.get("reasons", []):
        problems.append(f"{reason.get('code')}: {reason.get('detail')}")
    return problems


def check_slack(path):
    if not path.is_file():
        return [f"missing slack report {path}"], []
    problems = []
    lines = []
    clocks = 0
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if len(words) != 2:
            problems.append(f"unparsed slack line '{line}'")
            continue
        clock, value = words
        clocks += 1
        try:
            slack = float(value)
        except ValueError:
            problems.append(f"clock {clock} has no timed path")
            lines.append(f"clock {clock}: no timed path")
            continue
        lines.append(f"clock {clock}: worst setup slack {slack:.1f} ps")
        if slack < 0:
            problems.append(f"clock {clock} misses setup by {-slack:.1f} ps")
    if clocks == 0:
        problems.append(f"no clock in {path}")
    return problems, lines


if __name__ == "__main__":
    sys.exit(main())
