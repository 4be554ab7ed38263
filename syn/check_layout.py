#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
NO_PATH = 1e20
SHOWN = 20

SIGNOFF = "6_signoff.txt"
ROUTE_DRC = "5_route_drc.rpt"
FINAL = "6_finish.rpt"

DRC_START = re.compile(r"violation type:\s*(\S.*)$")
DRC_DETAIL = re.compile(r"\s+(srcs:|bbox\s*=|congestion information:|comment:)")

# power table of the final report, in watts
POWER_TITLE = re.compile(r"^finish report_power$")
POWER_CORNER = re.compile(r"^Corner:\s*(\S+)$")
POWER_MACRO = re.compile(r"^Macro\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s+\S+%$")


def main():
    parser = argparse.ArgumentParser(
        description="Pass criteria of a layout: every net routed, no router DRC violation, "
                    "no negative setup or hold slack at either corner, and the macros' leakage "
                    "from the final power table.")
    parser.add_argument("reports", type=Path, nargs="+", help="reports folder of one build")
    args = parser.parse_args()

    failed = False
    for folder in args.reports:
        problems, summary, leakage = check_build(folder)
        build = folder.parent.name
        print(f"layout {build}: {summary}")
        print(f"layout {build}: {leakage}")
        for problem in problems[:SHOWN]:
            print(f"layout {build}: FAIL {problem}")
        if len(problems) > SHOWN:
            print(f"layout {build}: FAIL and {len(problems) - SHOWN} more")
        if not problems:
            print(f"layout {build}: pass")
        failed |= bool(problems)
    return 1 if failed else 0


def check_build(folder):
    problems = []
    figures = read_signoff(folder / SIGNOFF, problems)
    violations = read_drc(folder / ROUTE_DRC, problems)
    macro_leakage = read_macro_leakage(folder / FINAL, problems)

    for key in ("cells", "area", "macros", "nets", "unrouted", "routed"):
        if key not in figures:
            problems.append(f"{SIGNOFF} has no {key} line")
    if figures.get("unrouted", 0):
        problems.append(f"{figures['unrouted']} of {figures.get('nets')} nets have no wire")
    if figures.get("routed", "yes") != "yes":
        problems.append("the router does not call the design routed")
    if "macros" in figures and figures["macros"] != len(figures["macro"]):
        problems.append(f"{figures['macros']} macros counted but {len(figures['macro'])} listed")
    if violations:
        problems.append(f"{violations} router DRC violations")

    for check in ("setup", "hold"):
        for corner in CORNERS:
            slack = figures[check].get(corner)
            if slack is None:
                problems.append(f"no {check} slack at corner {corner}")
            elif abs(slack) >= NO_PATH:
                problems.append(f"no {check} path timed at corner {corner}")
            elif slack < 0:
                problems.append(f"{check} slack {slack:.1f} ps at corner {corner}")

    slacks = " ".join(f"{check} {corner} {figures[check].get(corner, 'none')}"
                      for check in ("setup", "hold") for corner in CORNERS)
    summary = (f"{figures.get('cells', '?')} cells, area {figures.get('area', '?')} um2, "
               f"{figures.get('macros', '?')} macros, {slacks} ps, "
               f"{figures.get('nets', '?')} nets with {figures.get('unrouted', '?')} unrouted, "
               f"{violations if violations is not None else '?'} DRC violations")
    leakage = "macro leakage " + ", ".join(
        f"{corner} {macro_leakage[corner] * 1e3:.3g} mW" if corner in macro_leakage else f"{corner} ?"
        for corner in CORNERS) + f" for {figures.get('macros', '?')} macros"
    return problems, summary, leakage


def read_signoff(path, problems):
    figures = {"setup": {}, "hold": {}, "macro": []}
    if not path.is_file():
        problems.append(f"missing report {path}")
        return figures
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        try:
            key = words[0]
            if key in ("cells", "macros", "nets", "unrouted") and len(words) == 2:
                figures[key] = int(words[1])
            elif key == "area" and len(words) == 2:
                figures[key] = float(words[1])
            elif key == "routed" and len(words) == 2 and words[1] in ("yes", "no"):
                figures[key] = words[1]
            elif key in ("setup", "hold") and len(words) == 3:
                figures[key][words[1]] = float(words[2])
            elif key == "macro" and len(words) == 3:
                figures[key].append((words[1], words[2]))
            else:
                raise ValueError
        except ValueError:
            problems.append(f"unparsed line in {path}: '{line}'")
    return figures


def read_drc(path, problems):
    if not path.is_file():
        problems.append(f"missing report {path}")
        return None
    violations = 0
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        if DRC_START.match(line):
            violations += 1
        elif not (violations and DRC_DETAIL.match(line)):
            problems.append(f"unparsed line in {path}: '{line}'")
    return violations


# The macros' leakage is taken from the Macro row of the final power table,
# which prints three significant digits.
def read_macro_leakage(path, problems):
    leakage = {}
    if not path.is_file():
        problems.append(f"missing report {path}")
        return leakage
    inside = False
    corner = None
    for line in path.read_text().splitlines():
        line = line.strip()
        if POWER_TITLE.match(line):
            inside = True
            continue
        if not inside:
            continue
        if line.startswith("=" * 10):
            break
        found = POWER_CORNER.match(line)
        if found:
            corner = found.group(1)
            continue
        found = POWER_MACRO.match(line)
        if found:
            if corner is None or corner in leakage:
                problems.append(f"Macro power row out of place in {path}: '{line}'")
                continue
            try:
                leakage[corner] = float(found.group(3))
            except ValueError:
                problems.append(f"unparsed line in {path}: '{line}'")
    if not inside:
        problems.append(f"{FINAL} has no power section")
    for corner in CORNERS:
        if inside and corner not in leakage:
            problems.append(f"{FINAL} has no Macro power row at corner {corner}")
    return leakage


if __name__ == "__main__":
    sys.exit(main())
