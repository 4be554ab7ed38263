#!/usr/bin/env python3
"""Check sw/sacq_trk_regs.h against the register tables of the tracking interface specification."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
SPEC = ROOT / "doc" / "tracking_interface.rst"
HEADER = ROOT / "sw" / "sacq_trk_regs.h"

# registers that share one set of field names in the header
FIELD_PREFIX = {"IRQ_STATUS": "IRQ", "PLL_PULL_IN": "PLL", "PLL_TRACK": "PLL"}
FIELD = re.compile(r"\[(\d+)(?::(\d+))?\] ``([A-Z0-9_]+)``")


def list_tables(text):
    """Yield each list-table row as a list of cell texts."""
    row = None
    for line in text.splitlines():
        if line.startswith("   * - "):
            if row:
                yield row
            row = [line[7:].strip()]
        elif (line == "     -" or line.startswith("     - ")) and row is not None:
            row.append(line[7:].strip())
        elif row and line.startswith("      "):
            row[-1] += " " + line.strip()
        elif not line.strip() or not line.startswith(" "):
            if row:
                yield row
            row = None
    if row:
        yield row


def number(text):
    text = text.replace(",", "").replace("_", "")
    if re.fullmatch(r"0x[0-9A-Fa-f]+", text):
        return int(text, 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def header_defines():
    defines = {}
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define (SACQ_TRK_\w+) (0x[0-9A-F]+|\d+)u$", line)
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
        elif line.startswith("#define SACQ_TRK_"):
            defines.setdefault(line.split()[1].split("(")[0], None)
    return defines


def main():
    spec = SPEC.read_text()
    defines = header_defines()
    used = set()
    errors = []
    checks = 0

    def expect(name, value):
        nonlocal checks
        checks += 1
        used.add(name)
        if name not in defines:
            errors.append(f"{name} is missing, the specification gives 0x{value:X}")
        elif defines[name] != value:
            errors.append(f"{name} is 0x{defines[name]:X}, the specification gives 0x{value:X}")

    def expect_fields(register, description):
        prefix = FIELD_PREFIX.get(register, register)
        for high, low, field in FIELD.findall(description):
            lsb = int(low) if low else int(high)
            width = int(high) - lsb + 1
            if width == 1:
                expect(f"SACQ_TRK_{prefix}_{field}", 1 << lsb)
            else:
                expect(f"SACQ_TRK_{prefix}_{field}_LSB", lsb)
                expect(f"SACQ_TRK_{prefix}_{field}_WIDTH", width)

    sections = re.split(r"\n([A-Z][A-Za-z0-9 /-]+)\n[-~]+\n", spec)
    named = dict(zip(sections[1::2], sections[2::2]))
    for section in ("Constants", "Registers", "Channel registers", "Bit FIFO", "Channel states"):
        if section not in named:
            errors.append(f"the specification has no section {section}")
    if errors:
        print("\n".join(errors))
        return 1

    for row in list_tables(named["Constants"]):
        if row[0] == "``CHANNELS``":
            expect("SACQ_TRK_CHANNELS", number(row[1]))

    registers = 0
    for row in list_tables(named["Registers"]):
        base = re.fullmatch(r"0x([0-9A-F]+) \+ 0x([0-9A-F]+) c", row[0])
        if base:
            expect("SACQ_TRK_CHANNEL_BASE", int(base.group(1), 16))
            expect("SACQ_TRK_CHANNEL_STRIDE", int(base.group(2), 16))
            continue
        if len(row) != 5 or not row[1].startswith("``"):
            continue
        name = row[1].strip("`")
        registers += 1
        expect(f"SACQ_TRK_{name}", int(row[0], 16))
        reset = number(row[3])
        if reset:
            expect(f"SACQ_TRK_{name}_RESET", reset)
        elif f"SACQ_TRK_{name}_RESET" in defines:
            errors.append(f"SACQ_TRK_{name}_RESET is defined, the specification gives no nonzero reset")
        expect_fields(name, row[4])

    for row in list_tables(named["Channel registers"]):
        if len(row) == 3 and row[0].startswith("0x"):
            name = row[1].strip("`")
            registers += 1
            expect(f"SACQ_TRK_{name}", int(row[0], 16))
            expect_fields(name, row[2])
            if name == "CH_STATUS":
                for value, state in re.findall(r"(\d) (idle|starting or armed|pull-in|track)", row[2]):
                    label = {"idle": "IDLE", "starting or armed": "ARMED", "pull-in": "PULL_IN", "track": "TRACK"}[state]
                    expect(f"SACQ_TRK_STATE_{label}", int(value))

    for row in list_tables(named["Bit FIFO"]):
        if len(row) == 2 and row[0].startswith("["):
            expect_fields("BIT_DATA", f"{row[0]} {row[1]}")

    # every definition of the header has a check, but for the two helpers
    helpers = {"SACQ_TRK_REGS_H", "SACQ_TRK_CHANNEL", "SACQ_TRK_FIELD", "SACQ_TRK_MAKE"}
    for name in sorted(set(defines) - used - helpers):
        errors.append(f"{name} is not in the specification")
    if registers < 40:
        errors.append(f"only {registers} registers were read from the specification")

    for error in errors:
        print(f"check_trk_regs: {error}")
    print(f"check_trk_regs: {registers} registers, {checks} checks, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
