#!/usr/bin/env python3
# ============================================================================
# coverage.py : merged RTL coverage and cover point report
# ============================================================================

import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
import regress  # noqa: E402

COV = Path("build") / "cov"
EXCLUSIONS = Path("dv") / "coverage" / "exclusions.txt"
KNOWN_MISSES = Path("dv") / "coverage" / "known_misses.list"
PLAN = Path("doc") / "test_plan.rst"
FILE_LISTS = [Path("rtl") / "chf_full.f", Path("rtl") / "chf_stripped.f"]
HARNESS = ("dv/tb/", "dv/top/")
TARGET = 90.0
KINDS = ("line", "branch")
COUNTER_TABLE = "``COVER <name> <count>``"
PROCEDURAL = re.compile(r"^\s*(always\w*|initial|final|function|task)\b", re.M)
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/|\"[^\"\n]*\"", re.S)
CHECKS = re.compile(r"`ifndef SYNTHESIS.*?`endif", re.S)


def fail(problems, text):
    problems.append(text)
    print(f"FAIL {text}")


def read_known_misses(problems):
    """Units below target as "<unit> <kind> <reason>", cover points as "cover <name> <reason>"."""
    units = {}
    points = {}
    if not KNOWN_MISSES.is_file():
        fail(problems, f"{KNOWN_MISSES} is missing")
        return units, points
    for number, line in enumerate(KNOWN_MISSES.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split(None, 2)
        if len(fields) == 3 and fields[0] == "cover":
            points[fields[1]] = fields[2]
        elif len(fields) == 3 and fields[1] in KINDS:
            units[(fields[0], fields[1])] = fields[2]
        else:
            fail(problems, f"{KNOWN_MISSES}:{number}: unparsed line")
    return units, points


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


def list_files(path):
    files = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if line.startswith("-f "):
            files += list_files(Path(line[3:].strip()))
        elif line.endswith(".sv"):
            files.append(line)
    return files


def expected_logs():
    """Run logs of the instrumented regression, taken from the same plan as regress.py."""
    regress.BUILD = COV
    regress.coverage = True
    plan = []
    for directory in sorted((Path("dv") / "unit").glob("*/")):
        plan += regress.unit_plan(directory.name)
    plan += regress.top_plan(regress.TOP_BUILDS, regress.top_tests())
    return [log for name, build, files, top, runs in plan if build != "script"
            for seed, plusargs, log, post in runs]


def data_files(problems):
    regress_log = COV / "regress.log"
    known = set()
    if not regress_log.is_file():
        fail(problems, f"{regress_log} is missing")
    else:
        lines = regress_log.read_text(errors="replace").splitlines()
        if not any(re.fullmatch(r"\d+ passed, \d+ failed", line) for line in lines):
            fail(problems, f"{regress_log} has no summary line, the regression did not finish")
        for line in lines:
            if line.startswith("FAIL "):
                fail(problems, f"regression: {line[5:]}")
            found = re.match(r"KNOWN .*\((\S+\.log)\); known issue", line)
            if found:
                known.add(found.group(1))

    # A known failure counts for nothing, with or without a data file
    found = []
    for log in expected_logs():
        data = log.with_suffix(".dat")
        if str(log) in known:
            print(f"NOT COUNTED {data} (known failure)")
        elif data.is_file():
            found.append(data)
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
        found = re.fullmatch(r"C '\x01(.*)' (\d+)", line)
        items = found.group(1).split("\x01") if found else []
        if not found or not all("\x02" in item for item in items):
            fail(problems, f"{path}:{number}: unparsed line")
            continue
        points.append((dict(item.split("\x02", 1) for item in items), int(found.group(2))))
    return points


def merge(files, problems):
    merged = COV / "merged.dat"
    if merged.exists():
        merged.unlink()
    if not shutil.which("verilator_coverage"):
        fail(problems, "verilator_coverage is not on PATH")
        return None
    if not files:
        return None
    result = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files)],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        fail(problems, f"verilator_coverage merge failed: {result.stderr.strip()}")
        return None
    result = subprocess.run(["verilator_coverage", "--annotate", str(COV / "annotated"),
                             "--annotate-min", "1", str(merged)], capture_output=True, text=True)
    if result.returncode != 0:
        fail(problems, f"verilator_coverage annotate failed: {result.stderr.strip()}")
    return merged


def unit_of(name):
    parts = Path(name).parts
    return parts[1] if len(parts) > 2 else "top"


def counter_names(plan, problems):
    if COUNTER_TABLE not in plan:
        fail(problems, f"{PLAN} has no table of stress counters")
        return []
    section = plan.split(COUNTER_TABLE, 1)[1].split("\n5 ", 1)[0]
    rows = re.findall(r"^=+ +=+\n(.*?)^=+ +=+\n(.*?)^=+ +=+$", section, re.M | re.S)
    if not rows:
        fail(problems, f"{PLAN}: the table of stress counters does not parse")
        return []
    return re.findall(r"^([a-z_]+) {2,}", rows[0][1], re.M)


def main():
    os.chdir(ROOT)
    problems = []
    report = []

    def say(text=""):
        print(text)
        report.append(text)

    # Merge and annotate
    merged = merge(data_files(problems), problems)
    points = read_points(merged, problems) if merged else []
    exclusions = read_exclusions(problems)
    known_units, known_points = read_known_misses(problems)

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
    # Plain assignments, instances and parameter checks carry no point, so a
    # file of them alone may have none
    shipped = sorted({name for flist in FILE_LISTS for name in list_files(flist)})
    for name in shipped:
        code = CHECKS.sub("", COMMENT.sub("", Path(name).read_text()))
        countable = PROCEDURAL.search(code) or "?" in code
        if name not in seen_files and countable and not name.endswith("_pkg.sv"):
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
            reason = known_units.get((unit, kind))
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
    for unit, kind in sorted(known_units):
        if points and unit not in units:
            fail(problems, f"{KNOWN_MISSES} names unit {unit}, which has no points")

    # Cover points, each reached or listed with its reason
    reached = {}
    plan = PLAN.read_text()
    for group in sorted(set(re.findall(r"``(cg_\w+)``", plan))):
        bins = {name: count for name, count in cover.items() if name.startswith(group + ".")}
        if not bins:
            fail(problems, f"cover group {group} has no bins in the coverage data")
        reached.update(bins)
    properties = {name: count for name, count in cover.items() if name.startswith("c_")}
    if not properties:
        fail(problems, "no cover properties in the coverage data")
    reached.update(properties)

    # Counters printed by the stress test
    counters = defaultdict(int)
    for log in (COV / "log" / "top").rglob("stress_*.log"):
        for found in re.finditer(r"^COVER (\w+) (\d+)$", log.read_text(errors="replace"), re.M):
            counters[found.group(1)] += int(found.group(2))
    for name in counter_names(plan, problems):
        if name not in counters:
            fail(problems, f"stress counter {name} was not printed by any run")
        else:
            reached[name] = counters[name]

    say()
    for name, count in sorted(reached.items()):
        reason = known_points.get(name)
        if count:
            say(f"COVER {name} {count}")
            if reason:
                say(f"cover point {name} is reached and still listed in {KNOWN_MISSES}")
        elif reason:
            say(f"KNOWN NOT REACHED {name}; known issue: {reason}")
        else:
            fail(problems, f"cover point {name} is not reached")
            report.append(f"NOT REACHED {name}")
    for name in sorted(set(known_points) - set(reached)):
        if points:
            fail(problems, f"{KNOWN_MISSES} names cover point {name}, which is not in the data")

    for unit in units:
        for item in missed[unit]:
            report.append(f"MISSED {item}")
    COV.mkdir(parents=True, exist_ok=True)
    report = [f"FAIL {text}" for text in problems] + report
    (COV / "report.txt").write_text("\n".join(report) + "\n")
    say(f"coverage: {len(problems)} problems, report in {COV / 'report.txt'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
