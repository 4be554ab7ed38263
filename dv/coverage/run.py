#!/usr/bin/env python3

import argparse
import re
import shlex
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

BUILD_LISTS = ("rtl/sacq_small.f", "rtl/sacq_large.f", "rtl/sacq_trk.f")
LIMIT = 90.0


class CoverageError(Exception):
    pass


# tests
def simulator_tests(tests):
    chosen = []
    for test in tests:
        try:
            words = shlex.split(test.command)
        except ValueError as error:
            raise CoverageError(f"the command of test {test.name} is not parsed: {error}")
        if "make" not in words or "sim" not in words:
            continue
        simulator = next((word.split("=", 1)[1] for word in words if word.startswith("SIM=")), "verilator")
        if simulator == "verilator":
            chosen.append(test)
    return chosen


# data file
def parse_point(key):
    fields = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        fields[name] = value
    return fields


def read_data(path):
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line")
        fields = parse_point(match.group(1))
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def source_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def relative(path):
    candidate = Path(path)
    if candidate.is_absolute():
        try:
            return candidate.resolve().relative_to(ROOT).as_posix()
        except ValueError:
            return candidate.as_posix()
    return candidate.as_posix()


# exclusions
def read_exclusions(path):
    rtl = []
    covers = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 2)
        if len(words) < 3 or len(words[2].split()) < 3:
            raise CoverageError(f"{path}:{number}: expected FILE LINES REASON or cover NAME REASON")
        if words[0] == "cover":
            covers.append({"name": words[1], "reason": words[2], "line": number, "used": False})
            continue
        match = re.match(r"^(\d+)(?:-(\d+))?$", words[1])
        if not match:
            raise CoverageError(f"{path}:{number}: bad line range '{words[1]}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        rtl.append({"file": words[0], "first": first, "last": last, "reason": words[2], "line": number,
                    "used": False})
    return rtl, covers


def excluded(exclusions, file, line):
    for exclusion in exclusions:
        if exclusion["file"] == file and exclusion["first"] <= line <= exclusion["last"]:
            exclusion["used"] = True
            return True
    return False


def design_files():
    files = set()
    for name in BUILD_LISTS:
        list_path = ROOT / name
        if not list_path.exists():
            raise CoverageError(f"missing file list {name}")
        for line in list_path.read_text().splitlines():
            text = re.sub(r"//.*$|#.*$", "", line).strip()
            if text.endswith(".v") and text.startswith("rtl/"):
                files.add(text)
    return sorted(files)


def built_files(out_dir):
    """Source files read by the coverage builds, from Verilator's dependency files."""
    files = set()
    for depend in (out_dir / "vl").glob("*/V*__ver.d"):
        text = depend.read_text(errors="replace")
        files.update(relative(name) for name in text.partition(":")[2].split())
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(points, exclusions_path, out_dir, problems, notes):
    rtl_exclusions, cover_exclusions = read_exclusions(exclusions_path)
    files = design_files()
    built = built_files(out_dir)
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    covers = {}

    for point in points:
        file = relative(point.get("f", ""))
        kind = point.get("t")
        count = point["count"]
        if kind in ("user", "covergroup"):
            if not file.startswith("dv/"):
                continue
            name = point.get("h", "") if kind == "covergroup" else point.get("o", "")
            key = f"{file}:{point.get('l')} {name}"
            covers[key] = covers.get(key, 0) + count
            continue
        if file not in files or kind not in ("line", "branch"):
            continue
        line = int(point.get("l", "0"))
        for source_line in source_lines(point.get("S", "")):
            if not excluded(rtl_exclusions, file, source_line):
                lines[file][source_line] = lines[file].get(source_line, 0) + count
        if kind == "branch" or point.get("o") == "case":
            if not excluded(rtl_exclusions, file, line):
                key = (line, point.get("n"), point.get("o"))
                branches[file][key] = branches[file].get(key, 0) + count

    rows = []
    total = {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0}
    for file in files:
        if file not in lines and file not in branches:
            if file not in built:
                problems.append(f"{file}: no coverage data, no coverage build reads it")
            rows.append((file, None, file in built, 0, 0, 0, 0))
            continue
        line_hit = sum(1 for count in lines[file].values() if count)
        branch_hit = sum(1 for count in branches[file].values() if count)
        rows.append((file, percent(line_hit, len(lines[file])), percent(branch_hit, len(branches[file])),
                     line_hit, len(lines[file]), branch_hit, len(branches[file])))
        total["lines"] += len(lines[file])
        total["lines_hit"] += line_hit
        total["branches"] += len(branches[file])
        total["branches_hit"] += branch_hit

    for exclusion in rtl_exclusions:
        if not exclusion["used"]:
            problems.append(f"exclusion on line {exclusion['line']} ({exclusion['file']} "
                            f"{exclusion['first']}-{exclusion['last']}) matches no coverage point")

    cover_rows = []
    for key in sorted(covers):
        waiver = next((c for c in cover_exclusions if key.endswith(" " + c["name"])), None)
        if waiver:
            waiver["used"] = True
        cover_rows.append((key, covers[key], waiver))
        if covers[key] == 0 and not waiver:
            problems.append(f"cover point never hit: {key}")
    for waiver in cover_exclusions:
        if not waiver["used"]:
            problems.append(f"cover exclusion on line {waiver['line']} ({waiver['name']}) matches no cover point")
    if not covers:
        problems.append("no cover point in the coverage data: the testbench has no covergroup or cover property")

    line_total = percent(total["lines_hit"], total["lines"])
    branch_total = percent(total["branches_hit"], total["branches"])
    if line_total < LIMIT:
        problems.append(f"line coverage {line_total:.1f}% is below {LIMIT:.0f}%")
    if branch_total < LIMIT:
        problems.append(f"branch coverage {branch_total:.1f}% is below {LIMIT:.0f}%")

    text = [f"{'file':<44} {'line %':>7} {'lines':>11} {'branch %':>9} {'branches':>11}"]
    for file, line_pct, branch_pct, line_hit, line_count, branch_hit, branch_count in rows:
        if line_pct is None:
            text.append(f"{file:<44} {'no counters, instances and plain assignments only' if branch_pct else 'no data'}")
            continue
        text.append(f"{file:<44} {line_pct:7.1f} {line_hit:>5}/{line_count:<5} {branch_pct:9.1f} "
                    f"{branch_hit:>5}/{branch_count:<5}")
    text.append(f"{'total':<44} {line_total:7.1f} {total['lines_hit']:>5}/{total['lines']:<5} "
                f"{branch_total:9.1f} {total['branches_hit']:>5}/{total['branches']:<5}")
    text.append("")
    for file in files:
        missed_lines = sorted(line for line, count in lines.get(file, {}).items() if not count)
        missed_branches = sorted(key for key, count in branches.get(file, {}).items() if not count)
        if missed_lines:
            text.append(f"lines not hit: {file} {' '.join(str(line) for line in missed_lines)}")
        if missed_branches:
            text.append(f"branches not taken: {file} " +
                        " ".join(f"{line}:{column}:{kind}" for line, column, kind in missed_branches))
    text.append("")
    text.append(f"{len(rtl_exclusions)} exclusions, {len(cover_rows)} cover points")
    for key, count, waiver in cover_rows:
        note = f" (excluded: {waiver['reason']})" if waiver else ""
        text.append(f"  {count:>8}  {key}{note}")
    for note in notes:
        text.append(f"coverage: note: {note}")
    for problem in problems:
        text.append(f"coverage: {problem}")
    text.append("coverage: PASS" if not problems else "coverage: FAIL")
    (out_dir / "report.txt").write_text("\n".join(text) + "\n")
    print("\n".join(text))
    return not problems


def read_results(path):
    """Verdict of each test of the last make test, from the runner's results file."""
    if not path.exists():
        raise CoverageError(f"{relative(path)}: missing, make test has not run to its end")
    verdicts = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 3 or words[1] not in ("passed", "failed", "known"):
            raise CoverageError(f"{relative(path)}:{number}: unparsed line")
        verdicts[words[0]] = words[1]
    return verdicts


def main(argv=None):
    parser = argparse.ArgumentParser(description="Line, branch and cover point coverage of the RTL.")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage")
    parser.add_argument("--results", type=Path, default=ROOT / "build" / "tests" / run_tests.RESULTS)
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage" / "exclusions.txt")
    args = parser.parse_args(argv)

    data_dir = args.out / "data"
    problems = []
    notes = []
    try:
        tests = simulator_tests(run_tests.read_tests(ROOT / "dv" / "tests.list"))
        if not tests:
            raise CoverageError("the test list has no simulator test")
        verdicts = read_results(args.results)
        for test in tests:
            verdict = verdicts.get(test.name)
            if verdict is None:
                problems.append(f"test {test.name} did not run")
            elif verdict == "failed":
                problems.append(f"test {test.name} failed")
            if not list(data_dir.glob(f"{test.name}.*.dat")):
                # the simulator writes no data when a run stops at a fatal error
                if verdict == "known":
                    notes.append(f"no data file from the known failure {test.name}, its counts are left out")
                else:
                    problems.append(f"no data file from test {test.name}")
        files = sorted(data_dir.glob("*.dat"))
        if not files:
            raise CoverageError("no coverage data")
        # the merge skips a line that it cannot read, so each file is parsed first
        for path in files:
            read_data(path)
        merged = args.out / "merged.dat"
        subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in files],
                       check=True, cwd=ROOT, stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--annotate", str(args.out / "annotated"), "--annotate-min", "1",
                        str(merged)], check=True, cwd=ROOT, stdout=subprocess.DEVNULL)
        return 0 if report(read_data(merged), args.exclusions, args.out, problems, notes) else 1
    except (CoverageError, OSError, subprocess.CalledProcessError, run_tests.ListError) as error:
        problems.append(str(error))
    for problem in problems:
        print(f"coverage: {problem}")
    print("coverage: FAIL")
    return 1


if __name__ == "__main__":
    sys.exit(main())
