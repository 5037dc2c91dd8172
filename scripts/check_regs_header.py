#!/usr/bin/env python3
# ============================================================================
# check_regs_header.py : register header against the interface specification
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
HEADING = re.compile(r"^(\d+(?:\.\d+)*) \S")
ARRAY = re.compile(r"^(\w+)\[0\.\.(\d+)\]$")
DEFINE = re.compile(r"^#define\s+(CHF_\w+)\s+\(?(0x[0-9A-Fa-f]+|\d+)u?\)?\s*$")


def section(lines, number):
    """Lines of a numbered section, up to the next heading."""
    start = None
    for index, line in enumerate(lines):
        match = HEADING.match(line)
        is_heading = match and index + 1 < len(lines) and re.fullmatch(r"[=\-~]{3,}", lines[index + 1])
        if not is_heading:
            continue
        if start is not None:
            return lines[start:index]
        if match.group(1) == number:
            start = index + 2
    if start is None:
        raise SystemExit(f"section {number} not found")
    return lines[start:]


def table_after(lines, phrase=None):
    """Rows of the first simple table after a phrase, split on white space.

    Only the leading cells are used and none of them contains a space, so
    continuation lines (blank first cell) are dropped and a cell that runs
    into the next column still splits correctly.
    """
    if phrase is not None:
        lines = lines[next(i for i, line in enumerate(lines) if phrase in line):]
    borders = [i for i, line in enumerate(lines) if re.fullmatch(r"=+( +=+)+", line.strip())]
    if len(borders) < 3:
        raise SystemExit(f"table not found after '{phrase}'")
    return [line.split() for line in lines[borders[1] + 1:borders[2]] if line[:1].strip()]


def expected_defines(doc):
    expected = {}
    for offset, name, _access, reset, *_ in table_after(section(doc, "3.1")):
        array = ARRAY.match(name)
        if array:
            expected[f"CHF_REG_{array.group(1)}0"] = int(offset, 16)
            expected[f"CHF_{array.group(1)}_ENTRIES"] = int(array.group(2)) + 1
        else:
            expected[f"CHF_REG_{name}"] = int(offset, 16)
        if name == "ID":
            expected["CHF_ID_VALUE"] = int(reset, 16)
    for offset, name, *_ in table_after(section(doc, "3.5")):
        expected[f"CHF_REG_STAT_{name}"] = int(offset, 16)
    for code, name, *_ in table_after(section(doc, "4.1"), "job status codes"):
        expected[f"CHF_JOB_STATUS_{name}"] = int(code)
    for code, name, *_ in table_after(section(doc, "4.4"), "ray status codes"):
        expected[f"CHF_RAY_STATUS_{name}"] = int(code)
    for bit, name, *_ in table_after(section(doc, "8")):
        expected[f"CHF_ERROR_{name}"] = 1 << int(bit)
    return expected


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--doc", type=Path, default=ROOT / "doc" / "interface.rst")
    parser.add_argument("--header", type=Path, default=ROOT / "sw" / "include" / "chf_regs.h")
    args = parser.parse_args()

    # A file that cannot be read or parsed fails the check
    try:
        expected = expected_defines(args.doc.read_text().splitlines())
        header_lines = args.header.read_text().splitlines()
    except (OSError, SystemExit, StopIteration, ValueError) as error:
        print(f"cannot check: {error}")
        print("TEST FAILED")
        return 1
    header = {}
    for line in header_lines:
        match = DEFINE.match(line.strip())
        if match:
            header[match.group(1)] = int(match.group(2), 0)

    problems = []
    for name, value in sorted(expected.items()):
        if name not in header:
            problems.append(f"{name} is missing from the header")
        elif header[name] != value:
            problems.append(f"{name} is 0x{header[name]:X} in the header, 0x{value:X} in the specification")
    for name in sorted(header):
        if name.startswith("CHF_REG_") and name not in expected:
            problems.append(f"{name} is not in the specification")

    for problem in problems:
        print(problem)
    print(f"{len(expected)} definitions checked")
    print("TEST FAILED" if problems else "TEST PASSED")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
