#!/usr/bin/env python3

import argparse
import csv
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

MAX_WAIVED = 2
MITER_DEPTH = 4
MITER_SOLVER = "bitwuzla"
MITER_TIMEOUT_S = 1800
SIMULATOR = "fourstate"
ERROR_LIMIT = 100
# the files that make sim reads, and nothing else of the tree
RUN_PATHS = ("Makefile", "tools/flow.mk", "rtl", "dv/tb", "dv/model", "dv/harness", "dv/tests")
MAKE_VARIABLES = ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")
KILL_GRACE_S = 5


class TableError(Exception):
    pass


def read_table(path, prefix, missing=""):
    shown = path.relative_to(ROOT) if path.is_relative_to(ROOT) else path
    if not path.exists():
        raise TableError(f"{shown}: missing{missing}")
    with open(path, newline="") as handle:
        rows = list(csv.DictReader(handle))
    for row in rows:
        if not re.fullmatch(rf"{prefix}\d+", row.get("id") or ""):
            raise TableError(f"{shown}: row id {row.get('id')} is not {prefix} and a number")
        if not row.get("old") or not row.get("new") or row["old"] == row["new"]:
            raise TableError(f"{shown}: row {row.get('id')} has no fault")
        if not (row.get("line") or "").isdigit() or not (row.get("file") or "").startswith(f"{row.get('unit')}/"):
            raise TableError(f"{shown}: row {row.get('id')} has no line or no file of its unit")
    return rows


def block_of(row):
    return "tracking" if row["unit"].startswith("rtl/trk") else "acquisition"


def read_dispositions(path):
    dispositions = {}
    if not path.exists():
        return dispositions
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 2)
        if len(words) < 3 or words[1] not in ("equivalent", "waived"):
            raise TableError(f"{path}:{number}: expected ID equivalent|waived REASON")
        dispositions[words[0]] = (words[1], words[2])
    return dispositions


def check_waivers(rows, dispositions, path):
    """At most MAX_WAIVED waivers in each block, the acquisition rows with the reported ones and the tracking rows."""
    blocks = {row["id"]: block_of(row) for row in rows}
    for block in ("acquisition", "tracking"):
        waived = [key for key, (kind, _) in dispositions.items() if kind == "waived" and blocks.get(key) == block]
        if len(waived) > MAX_WAIVED:
            raise TableError(f"{path}: {len(waived)} {block} mutants waived, at most {MAX_WAIVED} may be")
    unknown = [key for key in dispositions if key not in blocks]
    if unknown:
        raise TableError(f"{path}: {' '.join(unknown)} not in the table")


def locate(lines, row):
    """Index of the row's line in the current file, or None when the line is gone."""
    number = int(row["line"]) - 1
    if 0 <= number < len(lines) and lines[number].strip() == row["old"]:
        return number
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index - number))


def copy_tree(target, shared=None):
    listing = subprocess.run(["git", "ls-files", "-co", "--exclude-standard", "-z", "--"] + list(RUN_PATHS),
                             cwd=ROOT, check=True, capture_output=True).stdout.decode().split("\0")
    if target.exists():
        shutil.rmtree(target)
    for name in filter(None, listing):
        source = ROOT / name
        if source.is_file():
            destination = target / name
            destination.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, destination)
    # the DPI libraries are built once, in the unchanged tree, from sources that no mutant touches;
    # copy2 keeps their times, so make finds them up to date
    if shared:
        shutil.copytree(shared, target / "build" / "dpi", copy_function=shutil.copy2)


def run_command(command, cwd, log, timeout):
    environment = {key: value for key, value in os.environ.items() if key not in MAKE_VARIABLES}
    environment["SIM_THREADS"] = "1"
    # a run that has failed stays failed, and some mutants make a checker fail in every cycle up to the watchdog
    environment["SIM_ERROR_LIMIT"] = str(ERROR_LIMIT)
    with open(log, "a") as handle:
        handle.write(f"# {command}\n")
        handle.flush()
        process = subprocess.Popen(command, shell=True, executable="/bin/bash", cwd=cwd, env=environment,
                                   stdin=subprocess.DEVNULL, stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(KILL_GRACE_S)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            return None


def simulator_commands(command):
    """The build and the run of a 'make sim' test on the four-state simulator, so a build error is told apart
    from a failed test."""
    try:
        lexer = shlex.shlex(command, posix=True, punctuation_chars=True)
        lexer.whitespace_split = True
        words = list(lexer)
    except ValueError:
        return None
    if words[:2] != ["make", "sim"] or any(set(word) <= set(lexer.punctuation_chars) for word in words):
        return None
    words = [word for word in words if not word.startswith("SIM=")] + [f"SIM={SIMULATOR}"]
    build = ["make", "sim-build"] + [word for word in words[2:] if not word.startswith("EXPECT=")]
    return shlex.join(build), shlex.join(words)


def list_files(path):
    """The files of a file list, without its comments and options."""
    names = []
    for line in path.read_text().splitlines():
        text = line.split("//", 1)[0].strip()
        if text and not text.startswith(("+", "-")):
            names.append(text)
    return names


def equivalence(row, tree, work):
    """Prove the mutant equal to the original by the sequential miter dv/formal/miter_<id>.sv, which
    instantiates the original and the mutated module as <module>_gold and <module>_gate."""
    file = row["file"]
    found = re.search(r"^\s*module\s+(\w+)", (ROOT / file).read_text(), re.M)
    harness = ROOT / "dv" / "formal" / f"miter_{row['id'].lower()}.sv"
    log = work / "equivalence.log"
    if not found or not harness.exists():
        log.write_text(f"no module in {file} or no harness {harness.relative_to(ROOT)}\n")
        return False
    module = found.group(1)
    proof = work / "miter"
    proof.mkdir(parents=True, exist_ok=True)
    for copy, source in (("gold", ROOT / file), ("gate", tree / file)):
        text = re.sub(rf"\bmodule\s+{module}\b", f"module {module}_{copy}", source.read_text(), count=1)
        (proof / f"{module}_{copy}.v").write_text(text)
    if (ROOT / "rtl" / "trk") in (ROOT / file).parents:
        # a tracking miter reads the tracking block's own file lists
        others = [ROOT / name for name in list_files(ROOT / "rtl" / "sacq_trk.f") + list_files(
            ROOT / "rtl" / "models" / "models.f") if ROOT / name != ROOT / file]
    else:
        # the acquisition miters leave the tracking block's files out
        others = sorted(path for path in (ROOT / "rtl").rglob("*.v")
                        if path != ROOT / file and (ROOT / "rtl" / "trk") not in path.parents)
    sources = [harness, proof / f"{module}_gold.v", proof / f"{module}_gate.v"] + others
    config = proof / "miter.sby"
    config.write_text(
        f"[options]\nmode prove\ndepth {MITER_DEPTH}\n\n"
        f"[engines]\nsmtbmc {MITER_SOLVER}\n\n"
        f"[script]\nread_slang -D FORMAL -I . --top {harness.stem} " + " ".join(path.name for path in sources) + "\n"
        # the table ROMs become logic, and registers without a reset power up at zero in both copies
        f"prep -top {harness.stem}\nmemory_map\nopt -keepdc -fast\nsetundef -init -zero\ncheck -assert\n\n"
        "[files]\n" + "\n".join(str(path) for path in sources + sorted((ROOT / "rtl" / "include").glob("*.vh"))) + "\n")
    status = run_command(f"sby -f -d {proof / 'run'} {config}", proof, log, MITER_TIMEOUT_S)
    return status == 0 and "DONE (PASS, rc=0)" in log.read_text(errors="replace")


def run_mutant(row, tests, dispositions, out_dir, shared):
    work = out_dir / row["id"]
    work.mkdir(parents=True, exist_ok=True)
    log = work / "run.log"
    log.write_text(f"# {row['id']}: {row['file']}:{row['line']} {row['operator']}\n")
    result = {"id": row["id"], "unit": row["unit"], "block": block_of(row), "test": row["test"], "note": ""}

    if row["test"] not in tests:
        result["status"] = "no test"
        result["note"] = row["test"] if row["test"] != "no test yet" else ""
        return result
    path = ROOT / row["file"]
    lines = path.read_text().splitlines(keepends=True) if path.exists() else []
    index = locate([line.rstrip("\n") for line in lines], row)
    if index is None:
        result["status"] = "line gone"
        return result
    if index + 1 != int(row["line"]):
        result["note"] = f"now line {index + 1}"

    tree = work / "tree"
    copy_tree(tree, shared)
    indent = re.match(r"^\s*", lines[index]).group(0)
    lines[index] = f"{indent}{row['new']}\n"
    (tree / row["file"]).write_text("".join(lines))

    test = tests[row["test"]]
    build, run = simulator_commands(test.command)
    if run_command(build, tree, log, test.timeout) != 0:
        result["status"] = "build error"
        return result
    status = run_command(run, tree, log, test.timeout)
    if status is None:
        result["status"] = "timeout"
    elif status != 0:
        result["status"] = "killed"
    else:
        result["status"] = "survived"
        kind, reason = dispositions.get(row["id"], (None, None))
        if kind == "waived":
            result["status"] = "waived"
            result["note"] = reason
        elif kind == "equivalent":
            proved = equivalence(row, tree, work)
            result["status"] = "equivalent" if proved else "survived"
            result["note"] = (f"{reason} Proved by k-induction, depth {MITER_DEPTH}." if proved
                              else "equivalence not proved, see equivalence.log")
    if result["status"] in ("killed", "equivalent", "waived"):
        shutil.rmtree(tree, ignore_errors=True)
    return result


def build_baseline(name, tests, tree, out_dir):
    log = out_dir / "baseline" / f"{name}.log"
    log.write_text(f"# {name} without a fault\n")
    build, _ = simulator_commands(tests[name].command)
    return run_command(build, tree, log, tests[name].timeout) == 0


def run_baseline(name, tests, tree, out_dir):
    """The test on the tree without a fault, so a test that fails on its own is never taken for a kill."""
    _, run = simulator_commands(tests[name].command)
    status = run_command(run, tree, out_dir / "baseline" / f"{name}.log", tests[name].timeout)
    return "passed" if status == 0 else ("timeout" if status is None else "failed")


def choose(rows, ids, units):
    units = [unit.rstrip("/") for unit in units]
    unknown = ([unit for unit in units if unit not in {row["unit"] for row in rows}] +
               [key for key in ids if key not in {row["id"] for row in rows}])
    if unknown:
        raise TableError(f"no mutant of {' '.join(unknown)} in the tables")
    chosen = [row for row in rows if (not ids or row["id"] in ids) and (not units or row["unit"] in units)]
    if not chosen:
        raise TableError("no mutant chosen")
    return chosen


def main(argv=None):
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy of the tree and run its test.")
    parser.add_argument("ids", nargs="*", help="only these mutants")
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "table.csv")
    parser.add_argument("--reported", type=Path, default=ROOT / "dv" / "mutants" / "reported.csv")
    parser.add_argument("--dispositions", type=Path, default=ROOT / "dv" / "mutants" / "dispositions.txt")
    parser.add_argument("--units", nargs="*", default=[], help="only the mutants of these units")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    args = parser.parse_args(argv)

    try:
        rows = read_table(args.table, "M", ", the draw has not been made (dv/mutants/draw.py)")
        rows += read_table(args.reported, "R")
        repeated = sorted({row["id"] for row in rows if [other["id"] for other in rows].count(row["id"]) > 1})
        if repeated:
            raise TableError(f"{' '.join(repeated)} named by more than one row")
        dispositions = read_dispositions(args.dispositions)
        check_waivers(rows, dispositions, args.dispositions)
        tests = {test.name: test for test in run_tests.read_tests(ROOT / "dv" / "tests.list")}
    except (TableError, OSError, run_tests.ListError) as error:
        print(f"mutants: {error}")
        print("0 passed, 0 failed")
        return 2
    try:
        chosen = choose(rows, args.ids, args.units)
    except TableError as error:
        print(f"mutants: {error}")
        print("0 passed, 0 failed")
        return 2
    names = sorted({row["test"] for row in chosen if row["test"] in tests})
    unusable = [name for name in names if not simulator_commands(tests[name].command)]
    if unusable:
        print(f"mutants: {' '.join(unusable)} not a single make sim command, so not run on the {SIMULATOR} simulator")
        print("0 passed, 0 failed")
        return 2

    args.out = args.out.resolve()
    args.out.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    baseline_tree = args.out / "baseline" / "tree"
    copy_tree(baseline_tree)

    # one after the other, so that a testbench's DPI library is compiled once
    built = {name: build_baseline(name, tests, baseline_tree, args.out) for name in names}
    shared = baseline_tree / "build" / "dpi"
    shared = shared if shared.is_dir() else None

    def timed(row):
        begin = time.monotonic()
        result = run_mutant(row, tests, dispositions, args.out, shared)
        result["seconds"] = f"{time.monotonic() - begin:.0f}"
        return result

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        waiting = {name: pool.submit(run_baseline, name, tests, baseline_tree, args.out)
                   for name in names if built[name]}
        results = list(pool.map(timed, chosen))
        baseline = {name: waiting[name].result() if name in waiting else "build error" for name in names}
    wall = time.monotonic() - start

    for result in results:
        if result["status"] == "killed" and baseline.get(result["test"]) != "passed":
            result["status"] = "test fails"
            result["note"] = f"the test {baseline.get(result['test'])} without the fault too"

    accepted = ("killed", "equivalent", "waived")
    with open(args.out / "results.csv", "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=("id", "unit", "test", "status", "seconds", "note"),
                                extrasaction="ignore",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(results)
    for name, status in baseline.items():
        print(f"baseline     {name}: {status}")
    for result in results:
        note = f" ({result['note']})" if result["note"] else ""
        print(f"{result['status']:<12} {result['id']:<5} {result['seconds']:>5} s  {result['unit']:<14} "
              f"{result['test']}{note}")
    passed = sum(1 for result in results if result["status"] in accepted)
    # the reported faults count with the acquisition rows
    for block in ("acquisition", "tracking"):
        counts = {}
        for result in results:
            if result["block"] == block:
                counts[result["status"]] = counts.get(result["status"], 0) + 1
        if counts:
            print(f"mutants, {block}: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    print(f"mutants: {len(results)} run in {wall:.0f} s with {max(1, args.jobs)} at once")
    failed = len(results) - passed + sum(1 for status in baseline.values() if status != "passed")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
