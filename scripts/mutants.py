#!/usr/bin/env python3
# ============================================================================
# mutants.py : planted RTL faults run against their killing tests
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import shutil
import sys
import threading
import time
from pathlib import Path

import process_group
import regress

ROOT = Path(__file__).resolve().parent.parent
TABLE = Path("dv") / "mutants" / "mutants.tsv"
WORK = Path("build") / "mutants"
COLUMNS = ["id", "class", "file", "old", "new", "test", "seed", "result"]
COMPILE_TIMEOUT = 1800

# An equivalence proof runs on the formal build, the smallest configuration
PROOF_LIST = Path("rtl") / "chf_formal.f"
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

# Wall and CPU seconds of the current task, by build, run and proof
ledger = threading.local()


def run_group(command, log, timeout, cwd=None, env=None, append=False, kind="build"):
    """Exit code of the command, or None when its process group was killed on a time-out."""
    with log.open("a" if append else "w") as out:
        status, _, _, seconds = process_group.run_group(command, timeout, out, cwd=cwd,
                                                        env=env)
    spent = ledger.spent.setdefault(kind, [0.0, 0.0])
    spent[0] += seconds[0]
    spent[1] += seconds[1]
    return status


def timed(function, *args):
    """Result of a task and what its commands cost."""
    ledger.spent = {}
    return function(*args), ledger.spent


def costs(spent):
    return ", ".join(f"{kind} {process_group.cost(seconds)}" for kind, seconds in spent.items())


def bench(test):
    name, *plusargs = test.split()
    kind, _, name = name.partition("/")
    if kind == "unit":
        return f"tb_{name}", Path("dv") / "unit" / name / "files.f", plusargs
    if kind == "top":
        return "tb_chf_top", Path("dv") / "top" / "files.f", [f"+test={name}", *plusargs]
    raise SystemExit(f"unknown test '{test}'")


def regression_plusargs(test, seed):
    """Plusargs of the top-level test as dv/top/tests.list runs it with this seed, so that
    a mutant meets the same cycle budget as the regression."""
    name, *plusargs = test.split()
    kind, _, name = name.partition("/")
    if kind != "top" or plusargs:
        return []
    for entry, entry_seed, extra, only, post in regress.top_tests():
        if entry == name and entry_seed == seed and not post:
            return extra
    return []


def keep_unchanged(objects, reference):
    """Give every generated file equal to the reference build its old time stamp."""
    kept = 0
    for path in objects.iterdir():
        original = reference / path.name
        if not path.is_file() or not original.is_file():
            continue
        mtime = original.stat().st_mtime_ns
        if path.stat().st_mtime_ns == mtime:
            continue
        if path.read_bytes() == original.read_bytes():
            os.utime(path, ns=(path.stat().st_atime_ns, mtime))
            kept += 1
    return kept


def build(tree, test, reference=None):
    """Verilates the bench in the tree and compiles it, reusing the objects of a
    reference build of the same bench where the generated C++ is unchanged."""
    top, files, _ = bench(test)
    objects = tree / f"obj_{top}"
    log = tree / "compile.log"
    shutil.rmtree(objects, ignore_errors=True)
    if reference is not None:
        shutil.copytree(reference, objects, symlinks=True)
    verilate = [
        "verilator", "--cc", "--exe", "--main", "--timing", "--assert", "--no-skip-identical",
        "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique",
        "-j", "1", "--output-groups", "0",
        "--Mdir", objects.name, "--top-module", top, "-o", top,
        "-f", "rtl/chf_full.f", "-f", str(files),
    ]
    status = run_group(verilate, log, COMPILE_TIMEOUT, cwd=tree)
    if status is None:
        return "compile time-out"
    if status != 0:
        return f"build error, see {log}"

    # Make then compiles only the C++ files that the fault changed. The files are not
    # grouped into larger ones, because a group is rebuilt when any of its files changes.
    if reference is not None:
        kept = keep_unchanged(objects, reference)
        with log.open("a") as out:
            out.write(f"mutants.py: {kept} generated files equal to {reference}\n")
    else:
        regress.share_runtime(objects, keep=False, shared=WORK / "verilated")
    status = run_group(["make", "-C", objects.name, "-f", f"V{top}.mk", "-j", "1",
                        "OPT_FAST=-O1", "OPT_GLOBAL=-O1"], log, COMPILE_TIMEOUT, cwd=tree,
                       append=True)
    if status is None:
        return "compile time-out"
    if status != 0:
        return f"build error, see {log}"
    if reference is None:
        regress.share_runtime(objects, keep=True, shared=WORK / "verilated")
    return None


def run(tree, test, seed, timeout):
    top, _, plusargs = bench(test)
    plusargs += regression_plusargs(test, seed)
    log = tree / f"run_{re.sub(r'[^A-Za-z0-9]+', '_', test)}_seed{seed}.log"
    command = [str(Path(f"obj_{top}") / top), "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}", f"+seed={seed}", *plusargs]
    status = run_group(command, log, timeout, cwd=tree, kind="run")
    if status is None:
        return "error", f"wall-clock time-out after {timeout} s"
    lines = log.read_text(errors="replace").splitlines()
    failures = [line.strip() for line in lines if any(mark in line for mark in KILL_MARKERS)]
    passed = any(line.strip() == "TEST PASSED" for line in lines)

    # A crash or a settling failure of the model is no kill
    if status < 0:
        return "error", f"signal {-status}, see {log}"
    if any("converge" in line for line in failures):
        return "error", f"model did not converge, see {log}"
    if failures:
        return "killed", failures[0][:100]
    if status == 0 and passed:
        return "passed", "TEST PASSED"
    return "error", f"exit code {status} without a failing check, see {log}"


def copy_sources(tree):
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(folder, tree / folder)


def run_mutant(mutant, reference, timeout):
    tree = WORK / mutant["id"]
    copy_sources(tree)
    problem = apply(mutant, tree)
    if problem:
        return "error", problem
    if mutant["result"] == "equivalent":
        return equivalence(mutant, tree)
    problem = build(tree, mutant["test"], reference)
    if problem:
        return "error", problem
    outcome = run(tree, mutant["test"], mutant["seed"], timeout)

    # A killed mutant's objects are of no further use and take much space
    if outcome[0] == "killed":
        shutil.rmtree(tree / f"obj_{bench(mutant['test'])[0]}", ignore_errors=True)
    return outcome


def build_baseline(top, test):
    """Builds one bench on the unmutated sources."""
    tree = WORK / "base" / top
    copy_sources(tree)
    return tree, build(tree, test)


def regression_label(test, seed):
    """The name under which scripts/regress.py reports this test on the full build."""
    name, *plusargs = test.split()
    kind, _, name = name.partition("/")
    if plusargs:
        return None
    if kind == "unit":
        return f"{name} full seed {seed}"
    return f"top full +test={name} seed {seed}"


def regression_passes(path):
    """Labels of the runs that a finished regression log reports as passed."""
    if path is None or not path.is_file():
        return set()
    lines = path.read_text(errors="replace").splitlines()
    if not any(re.fullmatch(r"\d+ passed, \d+ failed", line) for line in lines):
        return set()
    passes = set()
    for line in lines:
        found = re.match(r"PASS (.*? seed \S+)", line)
        if found:
            passes.add(found.group(1))
    return passes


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
        defines, files = flat_list(root, PROOF_LIST)
        sections += [f"[{name}]",
                     " ".join(["read_slang -D SYNTHESIS", *[f"-D {define}" for define in defines],
                               *blackboxes, *files, f"--top {module}"]),
                     f"prep -top {module}", ""]
    config = tree / "equivalence.eqy"
    config.write_text("\n".join([*sections, "[strategy sat]", "use sat", "depth 5", ""]))
    log = tree / "equivalence.log"
    status = run_group(["eqy", "-j", "1", "-f", "equivalence.eqy"], log, COMPILE_TIMEOUT,
                       cwd=tree, env={**os.environ, "TMPDIR": "/tmp"}, kind="proof")
    if status is None:
        return "error", "eqy time-out"
    text = log.read_text(errors="replace")
    if status == 0 and "Successfully proved designs equivalent" in text:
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
    parser.add_argument("--baseline-log", type=Path,
                        help="regression log of this tree whose passing runs stand as baselines")
    args = parser.parse_args()
    os.chdir(ROOT)
    process_group.kill_on_signals()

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
    started = time.monotonic()
    shutil.rmtree(WORK / "verilated", ignore_errors=True)

    # Every killing test passes first on the unmutated sources
    checked = [mutant for mutant in mutants if not mutant["result"].startswith("waived")]
    proofs = [mutant for mutant in checked if mutant["result"] == "equivalent"]
    benches = {}
    for mutant in checked:
        if mutant["result"] != "equivalent":
            benches.setdefault(bench(mutant["test"])[0], []).append(mutant)
    counts = {"killed": 0, "equivalent": 0, "survived": 0, "error": 0}

    # Killing tests that passed in the regression of the same tree are not run
    # again unmutated. A bench with one mutant is then built only mutated,
    # because its unmutated build would cost as much as the rebuild it saves.
    passes = regression_passes(args.baseline_log)
    reported = {}
    for top, group in benches.items():
        labels = [regression_label(mutant["test"], mutant["seed"]) for mutant in group]
        if all(label in passes for label in labels):
            reported[top] = sorted(set(labels))
    baseline_failures = 0
    spent_by_kind = {}

    def book(spent):
        for kind, (wall, cpu) in spent.items():
            total = spent_by_kind.setdefault(kind, [0, 0.0])
            total[0] += 1
            total[1] += cpu

    def report(mutant, result, spent):
        outcome, detail = result
        book(spent)
        label = f"{mutant['id']} {mutant['file']} {mutant['test']} seed {mutant['seed']}"
        if outcome == "killed" or outcome == mutant["result"] == "equivalent":
            name = outcome
        else:
            name = "survived" if outcome == "passed" else "error"
        counts[name] += 1
        print(f"{name.upper()} {label}: {detail} [{costs(spent)}]", flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Proofs and the top-level bench take longest, so they start first, and the
        # mutants of a bench follow once its unmutated build can be reused
        pending = {pool.submit(timed, run_mutant, mutant, None, args.timeout): ("mutant", mutant)
                   for mutant in proofs}
        order = sorted(benches, key=lambda top: (top != "tb_chf_top", -len(benches[top])))
        for top in order:
            if top in reported:
                for label in reported[top]:
                    print(f"PASS baseline {label} in {args.baseline_log}", flush=True)
            if top in reported and len(benches[top]) == 1:
                mutant = benches[top][0]
                pending[pool.submit(timed, run_mutant, mutant, None,
                                    args.timeout)] = ("mutant", mutant)
                continue
            pending[pool.submit(timed, build_baseline, top,
                                benches[top][0]["test"])] = ("build", top)
        while pending:
            done, _ = concurrent.futures.wait(pending,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item = pending.pop(future)
                result, spent = future.result()
                if kind == "build":
                    tree, problem = result
                    book(spent)
                    print(f"BUILD baseline {item} {costs(spent)}", flush=True)
                    reference = None if problem else tree / f"obj_{item}"
                    runs = []
                    for mutant in [] if item in reported else benches[item]:
                        if (mutant["test"], mutant["seed"]) not in runs:
                            runs.append((mutant["test"], mutant["seed"]))
                    for test, seed in runs:
                        if problem:
                            work = concurrent.futures.Future()
                            work.set_result((("error", problem), {}))
                        else:
                            work = pool.submit(timed, run, tree, test, seed, args.timeout)
                        pending[work] = ("base", (test, seed))
                    for mutant in benches[item]:
                        pending[pool.submit(timed, run_mutant, mutant, reference,
                                            args.timeout)] = ("mutant", mutant)
                elif kind == "base":
                    outcome, detail = result
                    test, seed = item
                    book(spent)
                    if outcome != "passed":
                        baseline_failures += 1
                        print(f"FAIL baseline {test} seed {seed}: {outcome}, {detail} "
                              f"[{costs(spent)}]", flush=True)
                    else:
                        print(f"PASS baseline {test} seed {seed} [{costs(spent)}]", flush=True)
                else:
                    report(item, result, spent)
    for mutant in waived:
        print(f"WAIVED {mutant['id']} {mutant['file']}: {mutant['result']}")

    wall = time.monotonic() - started
    cpu = process_group.TOTAL["cpu"]
    for kind, (count, seconds) in spent_by_kind.items():
        print(f"TIME {kind} {count} tasks, cpu {seconds:.1f} s")
    print(f"TIME total wall {wall:.1f} s, cpu {cpu:.1f} s with {args.jobs} jobs")
    print(f"{len(mutants)} mutants: {counts['killed']} killed, {counts['equivalent']} equivalent, "
          f"{len(waived)} waived, {counts['survived']} survived, {counts['error']} errors, "
          f"{baseline_failures} baseline failures")
    return 1 if counts["survived"] or counts["error"] or baseline_failures else 0


if __name__ == "__main__":
    sys.exit(main())
