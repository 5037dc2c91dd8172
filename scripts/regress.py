#!/usr/bin/env python3
# ============================================================================
# regress.py : Verilator builds and runs of the testbenches
# ============================================================================

import argparse
import concurrent.futures
import os
import shutil
import sys
import threading
import time
from pathlib import Path

from process_group import TOTAL, cost, kill_on_signals, run_group

ROOT = Path(__file__).resolve().parent.parent
BUILD = Path("build")
TOP_BUILDS = ["full", "stripped"]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

# The counters make the largest benches' C++ too slow to compile at -O2 in
# a few large groups, so coverage builds use -O1 and one object per file.
COVERAGE_CFLAGS = ["--output-groups", "0"]

coverage = False
perf = False
compile_timeout = 1800
runtime_lock = threading.Lock()


def optimize():
    """Make variables that set the level of the run-time code only. The __Slow files
    run once at start and stay at the compiler's -O0, because the largest of the
    instrumented top-level bench took over 200 CPU-seconds at -O1 and 15 at -O0."""
    level = "-O1" if coverage else "-O2"
    return [f"OPT_FAST={level}", f"OPT_GLOBAL={level}"]


def read_list(path, default):
    if not path.is_file():
        return default
    lines = [line.split("#", 1)[0].strip() for line in path.read_text().splitlines()]
    lines = [line for line in lines if line]
    return lines or default


def share_runtime(mdir, keep, shared=None):
    """Copies the objects of the Verilator runtime between benches built with one set of
    C++ flags."""
    shared = shared or BUILD / "sim" / "verilated"
    with runtime_lock:
        if keep:
            if not any(shared.glob("verilated*.o")):
                shared.mkdir(parents=True, exist_ok=True)
                for path in mdir.glob("verilated*.[od]"):
                    shutil.copy2(path, shared / path.name)
        else:
            for path in shared.glob("verilated*.[od]"):
                shutil.copy(path, mdir / path.name)


def compile_bench(name, build, files, top, jobs):
    if build == "script":
        return "script", None, (0.0, 0.0)
    mdir = BUILD / "sim" / name / build
    log = BUILD / "log" / name / build / "compile.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    mdir.mkdir(parents=True, exist_ok=True)
    flist = Path("rtl") / f"chf_{build}.f"
    if not flist.is_file():
        log.write_text(f"{flist} is missing\n")
        return None, f"{flist} is missing", (0.0, 0.0)
    if not files.is_file():
        log.write_text(f"{files} is missing\n")
        return None, f"{files} is missing", (0.0, 0.0)

    # Lint-class warnings are not fatal here because lint owns them
    command = [
        "verilator", "--cc", "--exe", "--main", "--timing", "--assert",
        "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique",
        *(COVERAGE_CFLAGS if coverage else []), "-j", str(jobs),
        "--Mdir", str(mdir), "--top-module", top, "-o", top,
        "-f", str(flist), "-f", str(files),
    ]
    if coverage:
        command += COVERAGE_FLAGS

    with log.open("w") as out:
        status, _, _, seconds = run_group(command, compile_timeout, out)
    if status is None:
        return None, "verilator time-out", seconds
    if status != 0:
        return None, f"verilator failed, see {log}", seconds

    # Every bench of a regression has the same C++ flags, so the runtime is compiled
    # once. The copies must be newer than the make file that Verilator has just written.
    share_runtime(mdir, keep=False)
    make = ["make", "-C", str(mdir), "-f", f"V{top}.mk", "-j", str(jobs), *optimize(), top]
    with log.open("a") as out:
        status, _, _, more = run_group(make, max(1, compile_timeout - seconds[0]), out)
    seconds = (seconds[0] + more[0], seconds[1] + more[1])
    if status is None:
        return None, "compile time-out", seconds
    if status != 0:
        return None, f"compile failed, see {log}", seconds
    share_runtime(mdir, keep=True)
    return mdir / top, None, seconds


def run_bench(binary, seed, plusargs, log, timeout, post=None):
    """The reason the run failed, or None, and its wall and CPU seconds."""
    spent = [0.0, 0.0]

    def group(command, out=None):
        status, output, errors, seconds = run_group(command, timeout, out)
        spent[0] += seconds[0]
        spent[1] += seconds[1]
        return status, output, errors

    problem = check_run(binary, seed, plusargs, log, timeout, post, group)
    return problem, tuple(spent)


def check_run(binary, seed, plusargs, log, timeout, post, group):
    log.parent.mkdir(parents=True, exist_ok=True)
    if binary == "script":
        command = ["bash", *plusargs]
    else:
        command = [
            str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
            f"+seed={seed}", *plusargs,
        ]
        if coverage:
            command.append(f"+verilator+coverage+file+{log.with_suffix('.dat')}")
    with log.open("w") as out:
        status, _, _ = group(command, out)
    if status is None:
        return f"time-out after {timeout} s"
    lines = log.read_text(errors="replace").splitlines()
    if perf:
        # Figures of a performance run go to the console, named by their run
        test = next((arg.split("=", 1)[1] for arg in plusargs if arg.startswith("+test=")), "-")
        for line in lines:
            if line.startswith(("METRIC", "TARGET")):
                print(f"{line} [{test} seed {seed}]", flush=True)
    if status != 0:
        return f"exit code {status}"
    for marker in ("TEST FAILED", "%Error", "%Fatal"):
        if any(marker in line for line in lines):
            return f"output contains {marker}"
    if not any(line.strip() == "TEST PASSED" for line in lines):
        return "no TEST PASSED line"
    if post:
        # A check that reads the run's output files, such as a result dump
        status, output, errors = group(["bash", "-c", post])
        if status is None:
            return "post check time-out"
        with log.open("a") as out:
            out.write(output + errors)
        lines = output.splitlines()
        for line in lines:
            if line.startswith(("METRIC", "TARGET")):
                print(line, flush=True)
        if status != 0 or "TEST PASSED" not in [line.strip() for line in lines]:
            return "post check failed"
    return None


def unit_plan(name):
    directory = Path("dv") / "unit" / name
    if (directory / "run").is_file():
        log = BUILD / "log" / name / "script" / "run.log"
        return [(name, "script", None, None, [("1", [str(directory / "run")], log, None)])]
    builds = read_list(directory / "builds", ["full"])
    seeds = read_list(directory / "seeds", ["1"])
    return [(name, build, directory / "files.f", f"tb_{name}",
             [(seed, [], BUILD / "log" / name / build / f"seed{seed}.log", None)
              for seed in seeds])
            for build in builds]


def top_plan(builds, tests):
    directory = Path("dv") / "top"
    plan = []
    for build in builds:
        runs = []
        for test, seed, extra, only, post in tests:
            if only and build not in only:
                continue
            if BUILD != Path("build"):
                extra = [arg.replace("build/", f"{BUILD}/") for arg in extra]
                post = post and post.replace("build/", f"{BUILD}/")
            log = BUILD / "log" / "top" / build / f"{test}_seed{seed}_{len(runs)}.log"
            if post:
                post = post.replace("{build}", build)
            runs.append((seed, [f"+test={test}", *[arg.replace("{build}", build) for arg in extra]],
                         log, post))
        plan.append(("top", build, directory / "files.f", "tb_chf_top", runs))
    return plan


def top_tests(name="tests.list"):
    tests = []
    for line in read_list(Path("dv") / "top" / name, []):
        line, _, post = line.partition("|")
        fields = line.split()
        if len(fields) < 2:
            raise SystemExit(f"dv/top/tests.list: bad line '{line}'")
        only = [field[1:] for field in fields[2:] if field.startswith("@")]
        extra = [field for field in fields[2:] if not field.startswith("@")]
        tests.append((fields[0], fields[1], extra, only, post.strip() or None))
    return tests


def known_failures():
    known = {}
    for line in read_list(Path("dv") / "known_failures.list", []):
        fields = line.split(None, 3)
        if len(fields) < 4:
            raise SystemExit(f"dv/known_failures.list: bad line '{line}'")
        known[tuple(fields[:3])] = fields[3]
    return known


def execute(plan, jobs, timeout):
    passed = 0
    failed = 0
    known_failed = 0

    # The runtime objects are kept for one regression only, so that a new Verilator
    # never links objects of the old one
    shutil.rmtree(BUILD / "sim" / "verilated", ignore_errors=True)
    known = known_failures()
    spent = {"build": [0, 0.0], "run": [0, 0.0]}
    compile_jobs = max(1, min(len(plan), jobs // 2))

    # The top-level benches are the longest builds, so they start first, and
    # the runs of a bench start as soon as its build is done.
    order = sorted(range(len(plan)), key=lambda index: plan[index][0] != "top")
    results = [[] for _ in plan]
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as run_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=compile_jobs) as compile_pool:
        builds = {}
        for index in order:
            name, build, files, top, runs = plan[index]
            future = compile_pool.submit(compile_bench, name, build, files, top,
                                         max(1, jobs // compile_jobs))
            builds[future] = index
        for future in concurrent.futures.as_completed(builds):
            index = builds[future]
            name, build, files, top, runs = plan[index]
            binary, problem, seconds = future.result()
            if build != "script":
                spent["build"][0] += 1
                spent["build"][1] += seconds[1]
            print(f"BUILD {name} {build} {cost(seconds)}", flush=True)
            for seed, plusargs, log, post in runs:
                test = plusargs[0].split("=", 1)[1] if plusargs and plusargs[0].startswith("+test=") else "-"
                label = " ".join([name, build, *plusargs[:1], f"seed {seed}"])
                reason = None
                for key in (f"{test}:{seed}", test):
                    reason = reason or known.get((name, build, key)) or known.get((name, "*", key))
                if binary is None:
                    results[index].append((label, log, None, problem, reason))
                else:
                    results[index].append((label, log, run_pool.submit(run_bench, binary, seed,
                                                                       plusargs, log, timeout,
                                                                       post),
                                           None, reason))
        for label, log, future, problem, reason in [run for runs in results for run in runs]:
            seconds = (0.0, 0.0)
            if future is not None:
                problem, seconds = future.result()
                spent["run"][0] += 1
                spent["run"][1] += seconds[1]
            if problem is None:
                passed += 1
                note = " (listed as a known failure, now passes)" if reason else ""
                print(f"PASS {label}{note} [{cost(seconds)}]")
            elif reason is not None:
                known_failed += 1
                print(f"KNOWN {label}: {problem} ({log}); known issue: {reason} "
                      f"[{cost(seconds)}]")
            else:
                failed += 1
                print(f"FAIL {label}: {problem} ({log}) [{cost(seconds)}]")
    if known_failed:
        print(f"{known_failed} known failures, each listed in dv/known_failures.list")
    for kind, (count, cpu) in spent.items():
        print(f"TIME {kind}s {count}, cpu {cpu:.1f} s")
    return passed, failed


def main():
    global BUILD, compile_timeout, coverage, perf
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", help="run one unit test directory")
    parser.add_argument("--top", help="run one top-level test")
    parser.add_argument("--perf", action="store_true", help="run dv/top/perf.list")
    parser.add_argument("--list", help="run a list of dv/top on both builds")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--build", default="full")
    parser.add_argument("--plusargs", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--compile-timeout", type=int, default=compile_timeout)
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage into build/cov")
    args = parser.parse_args()
    os.chdir(ROOT)
    kill_on_signals()
    compile_timeout = args.compile_timeout
    if args.coverage:
        BUILD = Path("build") / "cov"
        coverage = True

    started = time.monotonic()
    extra = args.plusargs.split()
    missing = 0
    if args.unit:
        if not (Path("dv") / "unit" / args.unit).is_dir():
            raise SystemExit(f"dv/unit/{args.unit} does not exist")
        plan = unit_plan(args.unit)
    elif args.perf:
        perf = True
        plan = top_plan([args.build], top_tests("perf.list"))
    elif args.list:
        plan = top_plan(TOP_BUILDS, top_tests(args.list))
    elif args.top:
        plan = top_plan([args.build], [(args.top, args.seed, extra, [], None)])
    else:
        plan = []
        for directory in sorted((Path("dv") / "unit").glob("*/")):
            plan += unit_plan(directory.name)
        if (Path("dv") / "top").is_dir():
            tests = top_tests()
            if not tests:
                print("FAIL top: dv/top/tests.list is missing or empty")
                missing = 1
            else:
                plan += top_plan(TOP_BUILDS, tests)

    passed, failed = execute(plan, args.jobs, args.timeout)
    failed += missing
    print(f"TIME total wall {time.monotonic() - started:.1f} s, cpu {TOTAL['cpu']:.1f} s "
          f"with {args.jobs} jobs")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
