#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : layout sign-off table of every module
# ============================================================================

import argparse
import math
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "pnr"
CORNERS = ("WC", "BC")

RESETS = tuple(f"reset_pins_{corner}" for corner in CORNERS)
INTEGERS = (
    "cells",
    "macros",
    "ports_without_delay",
    "unrouted_nets",
    "drc_violations",
    "reset_flops",
) + RESETS
CHECKS = ("setup", "hold", "recovery", "removal")
FIGURES = ("area_um2",) + tuple(
    f"{check}_ps_{corner}" for corner in CORNERS for check in CHECKS
)

# A module without reset flops has no recovery or removal path to give
RELEASE = tuple(f"{check}_ps_{corner}" for corner in CORNERS for check in CHECKS[2:])

# Flow steps that every routed layout has a timed log of
STEPS = (
    "1_2_yosys",
    "2_1_floorplan",
    "3_3_place_gp",
    "3_5_place_dp",
    "4_1_cts",
    "5_1_grt",
    "5_2_route",
    "6_report",
)

# The flow's run target does not time its script, so the sign-off log is
# required but carries no elapsed time line.
SIGNOFF_LOG = "signoff"

# OpenSTA reports about 1e30 for a slack it could not compute
NO_VALUE = 1e20

ELAPSED = re.compile(
    r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
    r"Peak memory: (\d+)KB\.$"
)


def parse_summary(path, errors):
    values = {}
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        key, _, value = line.partition(" ")
        value = value.strip()
        if key == "error":
            errors.append(f"{path}: {value}")
            continue
        if key in values:
            errors.append(f"{path}: {key} is given twice")
            continue
        if key == "design":
            values[key] = value
        elif key in INTEGERS:
            try:
                number = int(value)
            except ValueError:
                errors.append(f"{path}: {key} is not a number ({value})")
                continue
            if number < 0:
                errors.append(f"{path}: {key} is negative ({value})")
                continue
            values[key] = number
        elif key in RELEASE and value == "none":
            values[key] = None
        elif key in FIGURES:
            try:
                number = float(value)
            except ValueError:
                errors.append(f"{path}: {key} is not a number ({value})")
                continue
            if not math.isfinite(number) or abs(number) > NO_VALUE:
                errors.append(f"{path}: {key} has no value ({value})")
                continue
            values[key] = number
        else:
            errors.append(f"{path}: unknown line '{line}'")
    for key in ("design",) + INTEGERS + FIGURES:
        if key not in values:
            errors.append(f"{path}: {key} is missing")
    return values


def elapsed_lines(path, errors):
    found = []
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("Elapsed time:"):
            continue
        match = ELAPSED.match(line)
        if match:
            found.append(match)
        else:
            errors.append(f"{path}: unparsed line '{line}'")
    return found


def parse_logs(folder, errors):
    seconds = 0.0
    peak_kb = 0
    found = []
    for step in STEPS:
        path = folder / f"{step}.log"
        if not path.is_file():
            errors.append(f"{path} is missing")
            continue
        step_found = elapsed_lines(path, errors)
        if not step_found:
            errors.append(f"{path}: no elapsed time line")
        found += step_found
    signoff = folder / f"{SIGNOFF_LOG}.log"
    if not signoff.is_file():
        errors.append(f"{signoff} is missing")
    # The other logs (I/O placement, resizing, fill) are timed as well
    for path in sorted(folder.glob("*.log")):
        if path.stem in STEPS or path.stem == SIGNOFF_LOG:
            continue
        found += elapsed_lines(path, errors)
    for match in found:
        hours, minutes, secs, memory = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb


def check(values, errors, design, nickname):
    if values.get("design", nickname) != nickname:
        errors.append(f"{design}: the sign-off summary is of {values['design']}")
    if values.get("cells") == 0:
        errors.append(f"{design}: the layout holds no cells")
    for corner in CORNERS:
        for kind in CHECKS:
            slack = values.get(f"{kind}_ps_{corner}")
            if slack is not None and slack < 0:
                errors.append(f"{design}: {kind} slack {slack} ps at {corner}")
    flops = values.get("reset_flops", 0)
    if flops > 0:
        for key in RELEASE:
            if key in values and values[key] is None:
                errors.append(f"{design}: {key} has no path, with {flops} reset flops")
        for key in RESETS:
            if values.get(key) == 0:
                errors.append(f"{design}: {key} is 0, with {flops} reset flops")
    for key in ("ports_without_delay", "unrouted_nets", "drc_violations"):
        if values.get(key, 0) > 0:
            errors.append(f"{design}: {values[key]} {key.replace('_', ' ')}")


def slack_column(slack):
    return f"{'-':>9}" if slack is None else f"{slack:>9.1f}"


def main():
    parser = argparse.ArgumentParser(description="Layout sign-off table of every module")
    parser.add_argument("work", type=Path, help="flow work folder (WORK_HOME)")
    parser.add_argument("designs", nargs="+", help="module names, each as module or module:unit")
    parser.add_argument("--out", type=Path, help="table file")
    args = parser.parse_args()

    errors = []
    header = (
        f"{'module':<20} {'unit':<12} {'cells':>7} {'area_um2':>10} {'macros':>6} "
        + " ".join(f"{k[:5] + '_' + c:>9}" for c in CORNERS for k in CHECKS)
        + " "
        + " ".join(f"{'resets_' + c:>9}" for c in CORNERS)
        + f" {'unrouted':>8} {'drc':>5} {'wall_min':>8} {'peak_gb':>7}"
    )
    rows = [header]
    for entry in args.designs:
        design, _, unit = entry.partition(":")
        unit = unit or design
        nickname = f"{design}_layout"
        summary = args.work / "reports" / PLATFORM / nickname / VARIANT / "signoff.txt"
        logs = args.work / "logs" / PLATFORM / nickname / VARIANT
        final = args.work / "results" / PLATFORM / nickname / VARIANT / "6_final.odb"
        if not summary.is_file():
            errors.append(f"{summary} is missing")
            rows.append(f"{design:<20} {unit:<12} no sign-off summary")
            continue
        if not final.is_file():
            errors.append(f"{final} is missing")
        elif summary.stat().st_mtime < final.stat().st_mtime:
            errors.append(f"{summary} is older than {final}")
        values = parse_summary(summary, errors)
        seconds, peak_kb = parse_logs(logs, errors)
        check(values, errors, design, nickname)
        if any(key not in values for key in INTEGERS + FIGURES):
            rows.append(f"{design:<20} {unit:<12} incomplete sign-off summary")
            continue
        rows.append(
            f"{design:<20} {unit:<12} {values['cells']:>7} {values['area_um2']:>10.1f} "
            f"{values['macros']:>6} "
            + " ".join(slack_column(values[f"{k}_ps_{c}"]) for c in CORNERS for k in CHECKS)
            + " "
            + " ".join(f"{values[key]:>9}" for key in RESETS)
            + f" {values['unrouted_nets']:>8} {values['drc_violations']:>5}"
            f" {seconds / 60:>8.1f} {peak_kb / 1048576:>7.1f}"
        )

    text = "\n".join(rows) + "\n"
    print(text, end="")
    if args.out:
        args.out.write_text(text)
    for error in errors:
        print(f"Error: {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
