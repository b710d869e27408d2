#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of the tree and run the suite that must catch it.

A mutant is killed when its suite fails a test, the testbench cycle watchdog included.
A build error or a wall-clock time-out is no kill. The rows of dv/mutants/mutants.tsv are
deliberate test bugs and never touch the tree itself. The test column names a suite, or one
test of a top-level suite as suite:test.
"""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.tsv"
COPIED = ["Makefile", "rtl", "dv", "sw"]
BUILD_TARGET = {
    "tb-test": "tb-build-reduced",
    "cfr-unit": "cfr-unit-build",
    "dpd-unit": "dpd-unit-build",
    "band-unit": "band-unit-build",
    "oc-unit": "oc-unit-build",
    "accum-unit": "accum-unit-build",
    "solver-unit": "solver-unit-build",
    "stats-test": "tb-build-reduced",
}
TEST_LISTS = {
    "tb-test": ROOT / "dv" / "tb" / "tests_reduced.txt",
    "stats-test": ROOT / "dv" / "tb" / "tests_stats.txt",
}
MAX_WAIVERS = 2


def read_rows(path):
    lines = path.read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line.strip()]


def apply(row, tree):
    path = tree / row["file"]
    if not path.exists():
        return "line gone"
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def run(command, cwd, log, limit, usage, cache=None):
    # a mutant is decided by its first failing test, so the runners stop there
    environment = dict(os.environ, FAIL_FAST="1")
    # a job server of the calling make does not reach this process, so Verilator must not wait for it
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
        environment.pop(name, None)
    # the copies share one compiler cache with the tree's own builds; paths are hashed relative to
    # each copy, so only the C++ that the fault changes is compiled again
    if cache and shutil.which("ccache"):
        environment.update(OBJCACHE="ccache", CCACHE_DIR=str(cache), CCACHE_BASEDIR=str(cwd),
                           CCACHE_NOHASHDIR="1", CCACHE_SLOPPINESS="pch_defines,time_macros")
    start = time.monotonic()
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, env=environment,
                                   start_new_session=True)
        expired = threading.Event()

        def stop():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(limit, stop)
        timer.start()
        _, status, resources = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
    usage[0] += time.monotonic() - start
    usage[1] += resources.ru_utime + resources.ru_stime
    return None if expired.is_set() else process.returncode


def prove_equivalent(row, proof, tree, logs, jobs, limit, usage):
    """Prove with eqy that the mutated module equals the original one.

    The proof runs on smtbmc. eqy's sat strategy passed a register whose next state was inverted,
    so it cannot tell a fault behind a register from an equivalent one. The optional columns give
    parameter overrides of the top, yosys commands after prep, and nets that neither design matches.
    """
    sources = proof["sources"].split()
    gold = " ".join(str(ROOT / name) for name in sources)
    gate = " ".join(str(tree / name) for name in sources)
    top = proof["top"]
    params = "".join(f" -G {value}" for value in proof.get("params", "").split())
    script = "".join(f"{command.strip()}\n" for command in proof.get("script", "").split(";") if command.strip())
    nomatch = proof.get("nomatch", "").split()
    config = logs / "equivalence.eqy"
    text = (
        f"[gold]\nread_slang {gold} --top {top}{params}\nprep -top {top}\n{script}\n"
        f"[gate]\nread_slang {gate} --top {top}{params}\nprep -top {top}\n{script}\n"
    )
    if nomatch:
        text += f"[match {top}]\n" + "".join(f"gold-nomatch {net}\ngate-nomatch {net}\n" for net in nomatch) + "\n"
    config.write_text(text + "[strategy sby]\nuse sby\ndepth 10\nengine smtbmc yices\n")
    status = run(["eqy", "-f", "-j", str(jobs), "-d", str(logs / "equivalence"), str(config)], logs,
                 logs / "equivalence.log", limit, usage)
    return "equivalent" if status == 0 else "survived"


def run_mutant(row, work, jobs, limit, proofs, cache):
    usage = [0.0, 0.0]
    return row["id"], decide(row, work, jobs, limit, proofs, cache, usage), usage


def copy_tree(tree):
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, tree / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, tree / name)


def make_command(tree, jobs):
    # mutants run on the plain builds, without the coverage hook
    return ["make", "--no-print-directory", f"BUILD={tree / 'build'}", f"TB_JOBS={jobs}", f"JOBS={jobs}", "COVERAGE="]


def build_baseline(rows, work, jobs, limit, cache):
    """Build every bench that the mutants need once from an unchanged copy, which fills the cache."""
    tree = work / "baseline" / "tree"
    copy_tree(tree)
    targets = sorted({BUILD_TARGET[row["test"].partition(":")[0]] for row in rows
                      if row["test"].partition(":")[0] in BUILD_TARGET})
    usage = [0.0, 0.0]
    if not targets:
        return True, usage
    status = run(make_command(tree, jobs) + targets, tree, work / "baseline" / "build.log", limit, usage, cache)
    shutil.rmtree(tree / "build", ignore_errors=True)
    return status == 0, usage


def decide(row, work, jobs, limit, proofs, cache, usage):
    tree = work / row["id"] / "tree"
    copy_tree(tree)
    problem = apply(row, tree)
    if problem:
        return problem
    logs = work / row["id"]
    if row["id"] in proofs:
        return prove_equivalent(row, proofs[row["id"]], tree, logs, jobs, limit, usage)
    suite, _, test = row["test"].partition(":")
    if suite not in BUILD_TARGET:
        return "unknown suite"
    make = make_command(tree, jobs)
    if test:
        if suite not in TEST_LISTS:
            return "suite runs no single test"
        names = [line.split()[0] for line in TEST_LISTS[suite].read_text().splitlines()
                 if line.strip() and not line.lstrip().startswith("#")]
        if test not in names:
            return "test not found"
        make.append(f"TEST_ONLY={test}")

    status = run(make + [BUILD_TARGET[suite]], tree, logs / "build.log", limit, usage, cache)
    if status is None:
        return "build time-out"
    if status != 0:
        return "build error"

    status = run(make + [suite, "TB_PREBUILT=1"], tree, logs / "test.log", limit, usage, cache)
    if status is None or "wall-clock time-out" in (logs / "test.log").read_text():
        return "time-out"
    shutil.rmtree(tree / "build", ignore_errors=True)
    return "killed" if status != 0 else "survived"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    # most of a mutant's build comes from the cache, and Verilator and the test run on one core each
    parser.add_argument("--parallel", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--jobs", type=int, default=1, help="compile jobs and test runs per mutant")
    parser.add_argument("--cache", help="ccache folder shared with the tree's own builds")
    parser.add_argument("--limit", type=int, default=1800, help="wall-clock seconds per step")
    parser.add_argument("--only", nargs="*", help="mutant ids to run")
    parser.add_argument("--result-file")
    args = parser.parse_args()

    rows = read_rows(TABLE)
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    waivers = {row["id"]: row["reason"] for row in read_rows(WAIVERS)} if WAIVERS.exists() else {}
    proofs = {row["id"]: row for row in read_rows(EQUIVALENT)} if EQUIVALENT.exists() else {}
    work = pathlib.Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)

    cache = pathlib.Path(args.cache).resolve() if args.cache else work / "ccache"

    built, baseline = build_baseline(rows, work, args.parallel * args.jobs, args.limit, cache)
    print(f"baseline {'built' if built else 'build error'} {baseline[0]:.0f} s wall {baseline[1]:.0f} s cpu",
          flush=True)
    if not built:
        print(f"mutants: the unchanged tree does not build, see {work / 'baseline' / 'build.log'}")
        if args.result_file:
            pathlib.Path(args.result_file).write_text(f"0 passed, {len(rows)} failed\n")
        return 1

    # top-level mutants take longest, so they start first
    order = sorted(rows, key=lambda row: BUILD_TARGET.get(row["test"].partition(":")[0]) != "tb-build-reduced")
    outcome = {}
    usage = {}
    with concurrent.futures.ThreadPoolExecutor(args.parallel) as pool:
        futures = [pool.submit(run_mutant, row, work, args.jobs, args.limit, proofs, cache) for row in order]
        for future in concurrent.futures.as_completed(futures):
            mutant, result, usage[mutant] = future.result()
            outcome[mutant] = result
            print(f"{mutant} {result} {usage[mutant][0]:.0f} s wall {usage[mutant][1]:.0f} s cpu", flush=True)

    killed = survived = 0
    with open(work / "results.tsv", "w") as report:
        report.write("id\tunit\tclass\toperator\ttest\tresult\twall s\tcpu s\n")
        for row in rows:
            result = outcome[row["id"]]
            if result in ("killed", "equivalent"):
                killed += 1
            elif row["id"] in waivers:
                result += f" (waived: {waivers[row['id']]})"
            else:
                survived += 1
            report.write(f"{row['id']}\t{row['unit']}\t{row['class']}\t{row['operator']}\t{row['test']}\t{result}"
                         f"\t{usage[row['id']][0]:.0f}\t{usage[row['id']][1]:.0f}\n")
    print((work / "results.tsv").read_text())

    too_many = len(waivers) > MAX_WAIVERS
    if too_many:
        print(f"more than {MAX_WAIVERS} waivers")
    summary = f"{killed} passed, {survived + int(too_many)} failed"
    cpu = baseline[1] + sum(cpu for _, cpu in usage.values())
    print(f"mutants: {summary}, {cpu / 60:.1f} cpu minutes")
    if args.result_file:
        pathlib.Path(args.result_file).write_text(summary + "\n")
    return 0 if survived == 0 and not too_many else 1


if __name__ == "__main__":
    sys.exit(main())
