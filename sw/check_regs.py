#!/usr/bin/env python3
# usage: check_regs.py SPEC.rst HEADER.h

import re
import sys

FIELD = re.compile(r"\[(\d+)(?::(\d+))?\]\s+([A-Z][A-Z0-9_]*)(\s*\((\d+) to (\d+)\))?")
NUMBER = re.compile(r"^(0x[0-9A-Fa-f]+|\d+)")
DEFINE = re.compile(r"^\s*#\s*define\s+(AEG_\w+)(\(|\s+|$)(.*)$")
GUARD = "AEG_REGS_H"


def fail(message):
    print(f"check_regs: {message}")
    sys.exit(1)


def table_rows(spec_path):
    with open(spec_path, encoding="utf-8") as spec:
        lines = spec.read().splitlines()
    try:
        start = lines.index(".. list-table:: Register map")
    except ValueError:
        fail("no register map table in the specification")
    rows = []
    for line in lines[start + 1:]:
        if line.startswith("   * - "):
            rows.append([line[7:].strip()])
        elif line.startswith("     - ") and rows:
            rows[-1].append(line[7:].strip())
        elif line.startswith("       ") and rows:
            rows[-1][-1] += " " + line.strip()
        elif line.strip() == "" or line.startswith("   :"):
            if rows and line.strip() == "":
                break
        else:
            fail(f"unparsed line in the register map: {line!r}")
    if len(rows) < 2 or rows[0] != ["Offset", "Name", "Access", "Reset", "Fields"]:
        fail("register map has no header row or no registers")
    return rows[1:]


def expected_macros(rows):
    macros = {}
    for row in rows:
        if len(row) != 5:
            fail(f"register map row with {len(row)} cells: {row}")
        offset, name, _, reset, fields = row
        if not re.fullmatch(r"[A-Z][A-Z0-9_]*", name):
            fail(f"register name {name!r}")
        reset_number = NUMBER.match(reset)
        if not re.fullmatch(r"0x[0-9A-Fa-f]+", offset) or not reset_number:
            fail(f"offset {offset!r} or reset {reset!r} of {name}")
        macros[f"AEG_REG_{name}"] = int(offset, 16)
        macros[f"AEG_{name}_RESET"] = int(reset_number.group(1), 0)
        for match in FIELD.finditer(fields):
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            if high < low or high > 31:
                fail(f"field {match.group(0)!r} of {name}")
            field = f"AEG_{name}_{match.group(3)}"
            macros[f"{field}_SHIFT"] = low
            macros[f"{field}_MASK"] = ((1 << (high - low + 1)) - 1) << low
            if match.group(4):
                macros[f"{field}_MIN"] = int(match.group(5))
                macros[f"{field}_MAX"] = int(match.group(6))
    return macros


def header_macros(header_path):
    macros = {}
    with open(header_path, encoding="utf-8") as header:
        for number, line in enumerate(header, 1):
            match = DEFINE.match(line)
            if not match or match.group(2) == "(":
                continue
            name, value = match.group(1), match.group(3).strip()
            if name == GUARD and value == "":
                continue
            parsed = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)[uU]?", value)
            if not parsed:
                fail(f"line {number}: value {value!r} of {name} is not a number")
            if name in macros:
                fail(f"line {number}: {name} defined twice")
            macros[name] = int(parsed.group(1), 0)
    return macros


def main():
    if len(sys.argv) != 3:
        fail("usage: check_regs.py SPEC.rst HEADER.h")
    want = expected_macros(table_rows(sys.argv[1]))
    have = header_macros(sys.argv[2])
    errors = []
    for name in sorted(want.keys() - have.keys()):
        errors.append(f"missing from the header: {name} = {want[name]:#x}")
    for name in sorted(have.keys() - want.keys()):
        errors.append(f"not in the register map: {name}")
    for name in sorted(want.keys() & have.keys()):
        if want[name] != have[name]:
            errors.append(f"{name} is {have[name]:#x} in the header, {want[name]:#x} in the map")
    for error in errors:
        print(f"check_regs: {error}")
    if errors:
        sys.exit(1)
    print(f"check_regs: {len(want)} macros match the register map")


if __name__ == "__main__":
    main()
