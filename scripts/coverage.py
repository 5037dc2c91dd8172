#!/usr/bin/env python3
# ============================================================================
# coverage.py : merged RTL coverage and cover point report
# ============================================================================

import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
COV = Path("build") / "cov"
EXCLUSIONS = Path("dv") / "coverage" / "exclusions.txt"
KNOWN_MISSES = Path("dv") / "coverage" / "known_misses.list"
PLAN = Path("doc") / "test_plan.rst"
FILE_LISTS = [Path("rtl") / "chf_full.f", Path("rtl") / "chf_stripped.f"]
HARNESS = ("dv/tb/", "dv/top/")
TARGET = 90.0
KINDS = ("line", "branch")


def read_known_misses(problems):
    """Units listed as below target, one "unit kind reason" a line."""
    known = {}
    if not KNOWN_MISSES.is_file():
        fail(problems, f"{KNOWN_MISSES} is missing")
        return known
    for number, line in enumerate(KNOWN_MISSES.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split(None, 2)
        if len(fields) < 3 or fields[1] not in KINDS:
            fail(problems, f"{KNOWN_MISSES}:{number}: unparsed line")
            continue
        known[(fields[0], fields[1])] = fields[2]
    return known


def fail(problems, text):
    problems.append(text)
    print(f"FAIL {text}")


def list_files(path):
    files = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if line.startswith("-f "):
            files += list_files(Path(line[3:].strip()))
        elif line.endswith(".sv"):
            files.append(line)
    return files


def data_files(problems):
    known = set()
    regress_log = COV / "regress.log"
    if regress_log.is_file():
        for line in regress_log.read_text().splitlines():
            found = re.match(r"KNOWN .*\((\S+\.log)\); known issue", line)
            if found:
                known.add(found.group(1))
    found = []
    for log in sorted((COV / "log").rglob("*.log")):
        # Script units check generated files and write no coverage
        if log.name == "compile.log" or log.parent.name == "script":
            continue
        data = log.with_suffix(".dat")
        if data.is_file():
            found.append(data)
        elif str(log) in known:
            print(f"NODATA {log} (known failure, aborted before writing coverage)")
        else:
            fail(problems, f"missing coverage file {data}")
    if not found:
        fail(problems, f"no coverage files under {COV / 'log'}")
    return found


def read_points(path, problems):
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        found = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not found:
            fail(problems, f"{path}:{number}: unparsed line")
            continue
        fields = dict(item.split("\x02", 1) for item in found.group(1).split("\x01")[1:])
        points.append((fields, int(found.group(2))))
    return points


def read_exclusions(problems):
    exclusions = []
    if not EXCLUSIONS.is_file():
        fail(problems, f"{EXCLUSIONS} is missing")
        return exclusions
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        found = re.fullmatch(r"(\S+):(\d+)(?:-(\d+))?\s+(\S.*)", line)
        if not found:
            fail(problems, f"{EXCLUSIONS}:{number}: needs <file>:<line>[-<line>] <reason>")
            continue
        first = int(found.group(2))
        last = int(found.group(3) or first)
        exclusions.append([found.group(1), first, last, found.group(4), 0])
    return exclusions


def unit_of(name):
    parts = Path(name).parts
    return parts[1] if len(parts) > 2 else "top"


def main():
    import os
    os.chdir(ROOT)
    problems = []
    report = []

    def say(text=""):
        print(text)
        report.append(text)

    # Merge and annotate
    files = data_files(problems)
    merged = COV / "merged.dat"
    if files:
        result = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)],
                                capture_output=True, text=True)
        if result.returncode != 0 or not merged.is_file():
            fail(problems, f"verilator_coverage merge failed: {result.stderr.strip()}")
        else:
            subprocess.run(["verilator_coverage", "--annotate", str(COV / "annotated"),
                            "--annotate-min", "1", str(merged)], capture_output=True)
    points = read_points(merged, problems) if merged.is_file() else []
    exclusions = read_exclusions(problems)
    known_misses = read_known_misses(problems)

    # RTL points, merged over instances, parameter sets and builds
    rtl = {}
    cover = defaultdict(int)
    for fields, count in points:
        name = fields.get("f", "")
        kind = fields.get("t", "")
        if name.startswith("rtl/") and kind in KINDS:
            key = (name, int(fields["l"]), fields.get("n"), kind, fields.get("o"))
            rtl[key] = rtl.get(key, 0) + count
        elif name.startswith(HARNESS) and kind == "covergroup":
            cover[fields["h"]] += count
        elif name.startswith(HARNESS) and kind == "user":
            cover[fields["h"].split(".")[-1]] += count

    totals = defaultdict(lambda: [0, 0])
    seen_files = set()
    missed = defaultdict(list)
    for (name, line, column, kind, what), count in sorted(rtl.items()):
        seen_files.add(name)
        exclusion = next((item for item in exclusions
                          if item[0] == name and item[1] <= line <= item[2]), None)
        if exclusion:
            exclusion[4] += 1
            continue
        total = totals[(unit_of(name), kind)]
        total[1] += 1
        if count:
            total[0] += 1
        else:
            missed[unit_of(name)].append(f"{name}:{line} {kind} {what}")
    for name, first, last, reason, used in exclusions:
        if not used:
            fail(problems, f"exclusion {name}:{first}-{last} matches no coverage point")
    shipped = sorted({name for flist in FILE_LISTS for name in list_files(flist)})
    for name in shipped:
        if name not in seen_files and not name.endswith("_pkg.sv"):
            fail(problems, f"{name} has no coverage points")

    # Per unit figures
    say(f"{'Unit':<12} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6}")
    units = sorted({unit for unit, kind in totals})
    grand = {kind: [0, 0] for kind in KINDS}
    for unit in units:
        cells = []
        for kind in KINDS:
            hit, total = totals[(unit, kind)]
            grand[kind][0] += hit
            grand[kind][1] += total
            share = 100.0 * hit / total if total else 100.0
            cells.append(f"{hit:>6}/{total:<6} {share:6.1f}")
            reason = known_misses.get((unit, kind))
            if share < TARGET and reason:
                say(f"KNOWN unit {unit} {kind} coverage {share:.1f}% is below "
                    f"{TARGET:.0f}%; known issue: {reason}")
            elif share < TARGET:
                fail(problems, f"unit {unit} {kind} coverage {share:.1f}% is below {TARGET:.0f}%")
            elif reason:
                say(f"unit {unit} {kind} coverage {share:.1f}% meets the target and is "
                    f"still listed in {KNOWN_MISSES}")
        say(f"{unit:<12} {cells[0]} {cells[1]}")
    cells = [f"{hit:>6}/{total:<6} {100.0 * hit / max(total, 1):6.1f}"
             for hit, total in grand.values()]
    say(f"{'all':<12} {cells[0]} {cells[1]}")
    say(f"{sum(item[4] for item in exclusions)} points excluded by {len(exclusions)} "
        f"lines of {EXCLUSIONS}")

    # Cover groups and cover properties of the harness
    plan = PLAN.read_text()
    say()
    for group in sorted(set(re.findall(r"``(cg_\w+)``", plan))):
        bins = {name: count for name, count in cover.items() if name.startswith(group + ".")}
        if not bins:
            fail(problems, f"cover group {group} has no bins in the coverage data")
            continue
        unreached = sorted(name for name, count in bins.items() if count == 0)
        say(f"COVERGROUP {group} {len(bins) - len(unreached)}/{len(bins)} bins reached")
        for name in unreached:
            say(f"NOT REACHED {name}")
    properties = {name: count for name, count in cover.items() if name.startswith("c_")}
    if not properties:
        fail(problems, "no cover properties in the coverage data")
    for name, count in sorted(properties.items()):
        say(f"{'COVER' if count else 'NOT REACHED'} {name} {count}")

    # Counters printed by the stress test
    counters = defaultdict(int)
    for log in (COV / "log" / "top").rglob("stress_*.log"):
        for found in re.finditer(r"^COVER (\w+) (\d+)$", log.read_text(errors="replace"), re.M):
            counters[found.group(1)] += int(found.group(2))
    section = plan.split("``COVER <name> <count>``", 1)[-1].split("\n5 ", 1)[0]
    for name in re.findall(r"^([a-z_]+)\s{2,}", section, re.M):
        if name not in counters:
            fail(problems, f"stress counter {name} was not printed by any run")
        else:
            say(f"{'COVER' if counters[name] else 'NOT REACHED'} {name} {counters[name]}")

    for unit in units:
        for item in missed[unit]:
            report.append(f"MISSED {item}")
    (COV / "report.txt").write_text("\n".join(report) + "\n")
    say(f"coverage: {len(problems)} problems, report in {COV / 'report.txt'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
