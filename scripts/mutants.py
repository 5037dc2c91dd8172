#!/usr/bin/env python3
# ============================================================================
# mutants.py : planted RTL faults run against their killing tests
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = Path("dv") / "mutants" / "mutants.tsv"
WORK = Path("build") / "mutants"
COLUMNS = ["id", "class", "file", "old", "new", "test", "seed", "result"]
COMPILE_TIMEOUT = 1800
KILL_MARKERS = ("TEST FAILED", "%Error", "%Fatal", "watchdog")

# ============================================================================
# Pool
# ============================================================================

DECLARATION = re.compile(r"^(logic|localparam|parameter|input|output|inout|typedef|"
                         r"module|endmodule|import|genvar|function|endfunction|"
                         r"int|integer|bit|wire|reg|\.|\)|//|`)")
CONTROL_NAME = re.compile(r"valid|ready|state|count|ptr|pointer|busy|pend|stall|full|"
                          r"empty|done|grant|req|ack|enable|select|hit|miss|issue|retire|"
                          r"refs|abort|irq|err|fire|push|pop|wake|park|free|last|first|"
                          r"head|tail|wait|stop|flag|mask|owner|match|claim|accept|start|"
                          r"active|live|credit|turn|hold|kill|flush|clear|commit")


def logic_lines(path):
    """Lines of logic outside the assertion section, unique in their file."""
    text = path.read_text()
    lines = text.splitlines()
    inside_assertions = False
    for number, line in enumerate(lines, 1):
        stripped = line.strip()
        # The formal properties and their ghost state close the module
        if stripped == "// Formal properties":
            break
        if stripped.startswith("`ifndef SYNTHESIS"):
            inside_assertions = True
        if inside_assertions:
            if stripped.startswith("`endif"):
                inside_assertions = False
            continue
        if not stripped or DECLARATION.match(stripped):
            continue
        if stripped in ("begin", "end", "else", "else begin", "end else begin", "endcase",
                        "default: begin", "always_comb begin", "endgenerate", "generate"):
            continue
        if stripped.startswith(("always_ff", "always_comb", "for (", "end : ", "end else",
                                "default:", "$error", "$fatal")) and "if (" not in stripped:
            continue
        is_condition = bool(re.match(r"^(end else )?(if|unique case|case|unique if|"
                                     r"priority case)\s*\(", stripped))
        is_assignment = "<=" in stripped or re.search(r"[^=!<>]=[^=]", stripped)
        if not (is_condition or is_assignment) or not stripped.endswith((";", "begin")):
            continue
        if re.match(r"^[A-Z][A-Z0-9_]*\s*=", stripped):
            continue
        if "begin : g_" in stripped or "unused" in stripped or text.count(stripped) != 1:
            continue
        target, _, source = stripped.partition("=")
        control = (is_condition or bool(CONTROL_NAME.search(target.lower()))
                   or bool(re.search(r"\?|&&|\|\||==|!=|!|1'b", source)))
        yield number, stripped, "control" if control else "data"


def pool_files():
    files = sorted(Path("rtl").glob("chf_*/*.sv")) + sorted(Path("rtl/common").glob("*.sv"))
    return [path for path in files if not path.name.endswith("_pkg.sv")]


def write_pool(directory):
    directory.mkdir(parents=True, exist_ok=True)
    pools = {"control": [], "data": []}
    for path in pool_files():
        for number, stripped, kind in logic_lines(path):
            pools[kind].append(f"{path}:{number}: {stripped}")
    for kind, entries in pools.items():
        (directory / f"pool_{kind}.txt").write_text("\n".join(entries) + "\n")
        print(f"{directory / f'pool_{kind}.txt'}: {len(entries)} lines")


# ============================================================================
# Table
# ============================================================================

def read_table(path):
    mutants = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{path}:{number}: {len(fields)} fields, {len(COLUMNS)} expected")
        mutants.append(dict(zip(COLUMNS, fields)))
    if not mutants:
        raise SystemExit(f"{path}: no mutants")
    return mutants


def apply(mutant, tree):
    """Copy the sources and plant one fault, located by its exact old text."""
    target = tree / mutant["file"]
    if not target.is_file():
        return f"{mutant['file']} is missing"
    text = target.read_text()
    found = text.count(mutant["old"])
    lines = sum(1 for line in text.splitlines() if line.strip() == mutant["old"])
    if found != 1 or lines != 1:
        return f"old text found {found} times, {lines} as a whole line, in {mutant['file']}"
    target.write_text(text.replace(mutant["old"], mutant["new"]))
    return None


# ============================================================================
# Build and run
# ============================================================================

def bench(test):
    name, *plusargs = test.split()
    kind, _, name = name.partition("/")
    if kind == "unit":
        return f"tb_{name}", Path("dv") / "unit" / name / "files.f", plusargs
    if kind == "top":
        return "tb_chf_top", Path("dv") / "top" / "files.f", [f"+test={name}", *plusargs]
    raise SystemExit(f"unknown test '{test}'")


def build(tree, test):
    top, files, _ = bench(test)
    log = tree / "compile.log"
    command = [
        "verilator", "--binary", "--timing", "--assert",
        "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique",
        "-CFLAGS", "-O1", "-j", "1",
        "--Mdir", f"obj_{top}", "--top-module", top, "-o", top,
        "-f", "rtl/chf_full.f", "-f", str(files),
    ]
    try:
        with log.open("w") as out:
            result = subprocess.run(command, cwd=tree, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=COMPILE_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "compile time-out"
    if result.returncode != 0:
        return f"build error, see {log}"
    return None


def run(tree, test, seed, timeout):
    top, _, plusargs = bench(test)
    log = tree / f"run_{re.sub(r'[^A-Za-z0-9]+', '_', test)}_seed{seed}.log"
    command = [str(Path(f"obj_{top}") / top), "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}", f"+seed={seed}", *plusargs]
    try:
        with log.open("w") as out:
            result = subprocess.run(command, cwd=tree, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=timeout)
    except subprocess.TimeoutExpired:
        return "error", f"wall-clock time-out after {timeout} s"
    lines = log.read_text(errors="replace").splitlines()
    failures = [line.strip() for line in lines if any(mark in line for mark in KILL_MARKERS)]
    passed = any(line.strip() == "TEST PASSED" for line in lines)

    # A crash or a settling failure of the model is no kill
    if result.returncode < 0:
        return "error", f"signal {-result.returncode}, see {log}"
    if any("converge" in line for line in failures):
        return "error", f"model did not converge, see {log}"
    if failures:
        return "killed", failures[0][:100]
    if result.returncode == 0 and passed:
        return "passed", "TEST PASSED"
    return "error", f"exit code {result.returncode} without a failing check, see {log}"


def copy_sources(tree):
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(folder, tree / folder)


def run_mutant(mutant, timeout):
    tree = WORK / mutant["id"]
    copy_sources(tree)
    problem = apply(mutant, tree)
    if problem:
        return "error", problem
    if mutant["result"] == "equivalent":
        return equivalence(mutant, tree)
    problem = build(tree, mutant["test"])
    if problem:
        return "error", problem
    return run(tree, mutant["test"], mutant["seed"], timeout)


def run_baseline(top, runs, timeout):
    """Build one bench on the unmutated sources and run each test and seed on it."""
    tree = WORK / "base" / top
    copy_sources(tree)
    problem = build(tree, runs[0][0])
    if problem:
        return [("error", problem)] * len(runs)
    return [run(tree, test, seed, timeout) for test, seed in runs]


# ============================================================================
# Equivalence
# ============================================================================

def flat_list(tree, listing):
    """Sources and defines of a file list, with paths made absolute."""
    defines, files = [], []
    for line in (tree / listing).read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("-f "):
            more_defines, more_files = flat_list(tree, line[3:].strip())
            defines += more_defines
            files += more_files
        elif line.startswith("+define+"):
            defines += line[len("+define+"):].split("+")
        else:
            files.append(str((tree / line).resolve()))
    return defines, files


def equivalence(mutant, tree):
    """Proves the mutated module equal to the original one with eqy."""
    module = Path(mutant["file"]).stem
    blackboxes = [f"--blackboxed-module {Path(line).stem}"
                  for line in Path("rtl/macros.f").read_text().split() if line.endswith(".sv")]
    sections = []
    for name, root in (("gold", Path(".")), ("gate", tree)):
        defines, files = flat_list(root, "rtl/chf_full.f")
        sections += [f"[{name}]",
                     " ".join(["read_slang -D SYNTHESIS", *[f"-D {define}" for define in defines],
                               *blackboxes, *files, f"--top {module}"]),
                     f"prep -top {module}", ""]
    config = tree / "equivalence.eqy"
    config.write_text("\n".join([*sections, "[strategy sat]", "use sat", "depth 5", ""]))
    log = tree / "equivalence.log"
    try:
        with log.open("w") as out:
            result = subprocess.run(["eqy", "-j", "1", "-f", "equivalence.eqy"], cwd=tree, stdout=out,
                                    stderr=subprocess.STDOUT, timeout=COMPILE_TIMEOUT,
                                    env={**os.environ, "TMPDIR": "/tmp"})
    except subprocess.TimeoutExpired:
        return "error", "eqy time-out"
    text = log.read_text(errors="replace")
    if result.returncode == 0 and "Successfully proved designs equivalent" in text:
        return "equivalent", "eqy proved the mutant equal to the original"
    return "error", f"eqy did not prove equivalence, see {log}"


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pool", help="write the control and data pools to this folder")
    parser.add_argument("--only", help="comma-separated mutant ids")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=300)
    args = parser.parse_args()
    os.chdir(ROOT)

    if args.pool:
        write_pool(Path(args.pool))
        return 0

    mutants = read_table(TABLE)
    if args.only:
        wanted = set(args.only.split(","))
        mutants = [mutant for mutant in mutants if mutant["id"] in wanted]
    waived = [mutant for mutant in mutants if mutant["result"].startswith("waived")]
    if len(waived) > 2:
        print(f"FAIL {len(waived)} mutants waived, at most 2 are allowed")
        return 1
    started = time.time()

    # Every killing test passes first on the unmutated sources
    checked = [mutant for mutant in mutants if not mutant["result"].startswith("waived")]
    benches = {}
    for mutant in checked:
        if mutant["result"] == "equivalent":
            continue
        runs = benches.setdefault(bench(mutant["test"])[0], [])
        if (mutant["test"], mutant["seed"]) not in runs:
            runs.append((mutant["test"], mutant["seed"]))
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        bases = {top: pool.submit(run_baseline, top, runs, args.timeout)
                 for top, runs in sorted(benches.items())}
        # Proofs and top-level builds are the longest, so they start first
        slow = sorted(checked, key=lambda mutant: not mutant["test"].startswith(("eqy", "top/")))
        futures = {mutant["id"]: pool.submit(run_mutant, mutant, args.timeout) for mutant in slow}
        runs = [(mutant, futures[mutant["id"]]) for mutant in checked]
        for top, future in bases.items():
            for (test, seed), (outcome, detail) in zip(benches[top], future.result()):
                if outcome != "passed":
                    failed += 1
                    print(f"FAIL baseline {test} seed {seed}: {outcome}, {detail}", flush=True)
                else:
                    print(f"PASS baseline {test} seed {seed}", flush=True)
        for mutant, future in runs:
            outcome, detail = future.result()
            label = f"{mutant['id']} {mutant['file']} {mutant['test']} seed {mutant['seed']}"
            if outcome == "killed" or outcome == mutant["result"] == "equivalent":
                print(f"{outcome.upper()} {label}: {detail}", flush=True)
            else:
                failed += 1
                name = "SURVIVED" if outcome == "passed" else "ERROR"
                print(f"{name} {label}: {detail}", flush=True)
    for mutant in waived:
        print(f"WAIVED {mutant['id']} {mutant['file']}: {mutant['result']}")

    minutes = (time.time() - started) / 60
    print(f"{len(mutants)} mutants, {len(waived)} waived, {failed} failures, "
          f"{minutes:.1f} minutes with {args.jobs} jobs")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
