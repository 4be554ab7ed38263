#!/usr/bin/env python3

import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import operators  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent.parent
UNITS = ("rtl/capture", "rtl/resampler", "rtl/fft", "rtl/spectrum", "rtl/detector", "rtl/fine", "rtl/seq",
         "rtl/common")
# generated, or standing in for a library cell
SKIPPED_FILES = {"rtl/fft/sacq_fft_twiddle_rom.v", "rtl/common/sacq_clock_gate.v"}
COLUMNS = ("id", "draw", "unit", "file", "line", "class", "operator", "old", "new", "test")
SKIPPED_START = re.compile(
    r"^(module|endmodule|input|output|inout|parameter|localparam|integer|genvar|generate|endgenerate|function|"
    r"endfunction|task|endtask|initial|always|for|case|casez|endcase|begin|end|else\s*begin|else$|`|\.|\)|//)")
CONTROL_WORDS = {
    "valid", "ready", "state", "count", "counter", "ptr", "pointer", "level", "full", "empty", "busy", "flush",
    "start", "first", "last", "done", "grant", "pending", "enable", "en", "ce", "we", "req", "ack", "idle", "run",
    "running", "active", "sel", "select", "hit", "stop", "abort", "aborting", "wake", "awake", "sleep", "take",
    "alloc", "head", "used", "entry", "wait", "hold", "error", "overflow", "toggle", "seen", "issue", "parity",
    "push", "pop", "write", "read", "end", "next", "mode", "block", "row", "index", "addr", "rst", "started",
    "received", "drop", "dump", "load", "clear", "settle", "settling", "flag", "flags", "refused", "irq",
}


def strip_comments(lines):
    text = []
    in_block = False
    for line in lines:
        out = ""
        index = 0
        while index < len(line):
            if in_block:
                end = line.find("*/", index)
                if end < 0:
                    index = len(line)
                else:
                    in_block = False
                    index = end + 2
            elif line.startswith("/*", index):
                in_block = True
                index += 2
            elif line.startswith("//", index):
                break
            else:
                out += line[index]
                index += 1
        text.append(out.rstrip())
    return text


def in_reset_branch(code, number):
    """True when the line sits directly in an 'if (!rst_n ...)' branch."""
    indent = len(code[number]) - len(code[number].lstrip())
    for above in range(number - 1, max(number - 40, -1), -1):
        line = code[above]
        if not line.strip():
            continue
        depth = len(line) - len(line.lstrip())
        if depth < indent:
            return bool(re.search(r"\bif\s*\(\s*!\s*\w*rst_n", line)) and "else" not in line
    return False


def classify(text):
    stripped = text.strip()
    if re.match(r"^(else\s+)?if\s*\(", stripped):
        return "control"
    target = re.split(r"<=|(?<![=!<>])=(?!=)", stripped, maxsplit=1)[0]
    target = re.sub(r"^(assign|wire)\s+|\[[^\]]*\]", " ", target)
    words = set(re.split(r"[^a-z0-9]+", target.lower()))
    return "control" if words & CONTROL_WORDS else "datapath"


def candidates(path):
    relative = path.relative_to(ROOT).as_posix()
    lines = path.read_text().splitlines()
    code = strip_comments(lines)
    found = []
    for number, text in enumerate(code):
        stripped = text.strip()
        if not stripped or SKIPPED_START.match(stripped) or "$" in stripped or ": g_" in stripped:
            continue
        if re.match(r"^(wire|reg)\b", stripped) and "=" not in stripped:
            continue
        if not (stripped.endswith(";") or re.match(r"^(else\s+)?if\s*\(", stripped)):
            continue
        if stripped.endswith(";") and not re.match(r"^(assign\s+|wire\s+)?[\w\[\]:+\-*{}, .']+?\s*(<=|=)", stripped):
            continue
        in_reset = in_reset_branch(code, number)
        faults = operators.applicable(text, in_reset)
        if faults:
            found.append({"file": relative, "line": number + 1, "old": lines[number].strip(),
                          "class": classify(text), "faults": faults})
    return found


def unit_of(file):
    return next(unit for unit in UNITS if file.startswith(unit + "/"))


def read_unit_tests(path, test_names):
    tests = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        words = text.split()
        if len(words) != 2 or words[0] not in UNITS:
            raise SystemExit(f"{path}:{number}: expected UNIT TEST")
        tests[words[0]] = words[1] if words[1] in test_names else "no test yet"
    return tests


def test_names():
    names = set()
    for line in (ROOT / "dv" / "tests.list").read_text().splitlines():
        words = line.split(None, 2)
        if len(words) == 3 and not words[0].startswith("#"):
            names.add(words[0])
    return names


def random_source(seed, path):
    # shuf reads its random bytes from this file, so one seed gives one draw
    stream = hashlib.shake_256(f"stresa-acq mutants {seed}".encode()).digest(1 << 20)
    path.write_bytes(stream)


def shuffle(pool, count, source, work):
    listing = work / "pool.txt"
    listing.write_text("".join(f"{item['file']}:{item['line']}\n" for item in pool))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
                            check=True, capture_output=True, text=True)
    index = {f"{item['file']}:{item['line']}": item for item in pool}
    return [index[key] for key in result.stdout.split()]


def pick_fault(seed, item):
    # a stuck bit fits every assignment, so it is taken only where nothing else fits
    faults = [fault for fault in item["faults"] if fault[0] != "stuck bit"] or item["faults"]
    digest = hashlib.sha256(f"{seed}:{item['file']}:{item['line']}".encode()).digest()
    return faults[int.from_bytes(digest[:4], "big") % len(faults)]


def current_line(row):
    """File and line of a row in the current RTL, found by its text when the line has moved."""
    path = ROOT / row["file"]
    lines = [line.strip() for line in path.read_text().splitlines()] if path.exists() else []
    matches = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
    if not matches:
        return (row["file"], int(row["line"]))
    return (row["file"], min(matches, key=lambda number: abs(number - int(row["line"]))))


def read_table(path):
    if not path.exists():
        return []
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle))


def write_table(path, rows, seed_note):
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    rst = path.with_suffix(".rst")
    lines = ["Mutant table", "============", "",
             "Every row is a deliberate test bug. It is applied to a copy of the tree by the mutant runner and never "
             "enters the design.", "", seed_note, "", ".. list-table::", "   :header-rows: 1", ""]
    lines += ["   * - " + "\n     - ".join(title.capitalize() for title in COLUMNS)]
    for row in rows:
        cells = [row[column] for column in COLUMNS]
        cells[7] = f"``{cells[7]}``"
        cells[8] = f"``{cells[8]}``"
        lines.append("   * - " + "\n     - ".join(cells))
    rst.write_text("\n".join(lines) + "\n")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Draw mutant lines with shuf and pick their faults.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "table.csv")
    parser.add_argument("--tests", type=Path, default=ROOT / "dv" / "mutants" / "unit_tests.txt")
    parser.add_argument("--add", action="store_true", help="add rows to an existing table")
    parser.add_argument("--fill", type=int, help="with --add, draw each class up to half of this many rows")
    args = parser.parse_args(argv)

    existing = read_table(args.table)
    if existing and not args.add:
        raise SystemExit(f"{args.table} already holds {len(existing)} rows: a later draw only adds rows (--add)")
    if args.fill is not None and not args.add:
        raise SystemExit("--fill tops up an existing table and needs --add")
    total = args.count if args.fill is None else args.fill
    if total % 2:
        raise SystemExit("the count must be even, half control and half datapath")
    wanted = {kind: total // 2 for kind in ("control", "datapath")}
    if args.fill is not None:
        # rows that left the table are replaced within their own class
        for kind in wanted:
            wanted[kind] = max(0, wanted[kind] - sum(1 for row in existing if row["class"] == kind))
    if any(row["draw"] == str(args.seed) for row in existing):
        raise SystemExit(f"seed {args.seed} has already drawn rows of {args.table}: a new draw takes a new seed")
    taken = {current_line(row) for row in existing}

    pool = []
    for unit in UNITS:
        for path in sorted((ROOT / unit).glob("*.v")):
            if path.relative_to(ROOT).as_posix() not in SKIPPED_FILES:
                pool += [item for item in candidates(path) if (item["file"], item["line"]) not in taken]
    unit_tests = read_unit_tests(args.tests, test_names())

    rows = list(existing)
    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)
    with tempfile.TemporaryDirectory() as work:
        work = Path(work)
        source = work / "random.bin"
        random_source(args.seed, source)
        drawn = []
        for kind in ("control", "datapath"):
            kind_pool = [item for item in pool if item["class"] == kind]
            if len(kind_pool) < wanted[kind]:
                raise SystemExit(f"only {len(kind_pool)} {kind} lines to draw from")
            if wanted[kind]:
                drawn += shuffle(kind_pool, wanted[kind], source, work)
    if not drawn:
        raise SystemExit(f"{args.table} already holds its rows of each class")
    for item in drawn:
        operator, new = pick_fault(args.seed, item)
        indent = re.match(r"^\s*", new).group(0)
        rows.append({"id": f"M{next_id:02d}", "draw": str(args.seed), "unit": unit_of(item["file"]), "file": item["file"],
                     "line": str(item["line"]), "class": item["class"], "operator": operator, "old": item["old"],
                     "new": new[len(indent):].strip(), "test": unit_tests.get(unit_of(item["file"]), "no test yet")})
        next_id += 1

    seeds = sorted({int(row["draw"]) for row in rows})
    write_table(args.table, rows, "Each draw takes its lines with shuf from a random source made from its seed "
                                  f"(seeds {', '.join(str(seed) for seed in seeds)}).")
    counts = {kind: sum(1 for item in drawn if item["class"] == kind) for kind in ("control", "datapath")}
    print(f"{len(drawn)} rows added to {args.table} ({counts['control']} control, {counts['datapath']} datapath), "
          f"{len(rows)} in all")
    return 0


if __name__ == "__main__":
    sys.exit(main())
