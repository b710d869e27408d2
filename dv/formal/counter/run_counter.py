#!/usr/bin/env python3
import argparse
import os
import pathlib
import re
import shutil
import subprocess

TIME_LIMIT = 600
HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
COUNTER = ROOT / "rtl/common/crb_sat_counter.sv"
PACKAGE = ROOT / "rtl/pkg/crb_pkg.sv"
PROPS = HERE / "crb_counter_props.sv"

# deliberate test bugs, applied to copies in the build folder; each proof must fail on them
MUTANTS = {
    "mutant_wrap": ("count_nxt = sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];",
                    "count_nxt = sum[COUNT_W-1:0];"),
    "mutant_clear_lost": ("base = i_clear ? '0 : count_r;", "base = count_r;"),
}


def run(command, cwd):
    try:
        result = subprocess.run(command, cwd=cwd, capture_output=True, text=True,
                                timeout=TIME_LIMIT, check=False)
    except subprocess.TimeoutExpired:
        return None, f"time-out after {TIME_LIMIT} s"
    except OSError as error:
        return None, f"cannot run {command[0]}: {error}"
    return result, (result.stdout + result.stderr)


def sby_status(output):
    match = re.search(r"DONE \((\w+), rc=\d+\)", output)
    return match.group(1) if match else None


def proof(build, task):
    work = build / task
    result, output = run(["sby", "-f", "-d", str(work), str(HERE / "counter.sby"), task], HERE)
    status = sby_status(output) if result else None
    return status == "PASS", f"sby status {status}" if result else output


def mutant(build, name, old, new):
    work = build / name
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    text = COUNTER.read_text()
    if text.count(old) != 1:
        return False, "mutant line not found once"
    (work / "crb_sat_counter.sv").write_text(text.replace(old, new))
    shutil.copy(PACKAGE, work)
    shutil.copy(PROPS, work)
    shutil.copy(HERE / "counter_mutant.sby", work)
    result, output = run(["sby", "-f", "counter_mutant.sby"], work)
    status = sby_status(output) if result else None
    # only a counterexample kills the mutant, an error or a time-out does not
    return status == "FAIL", f"sby status {status}" if result else output


def simulation(build):
    work = build / "sim"
    sources = [str(PACKAGE), str(COUNTER), str(PROPS), str(HERE / "crb_counter_props_tb.sv")]
    result, output = run(["verilator", "--binary", "--timing", "--assert", "--x-initial", "unique",
                          "--x-assign", "unique", "-Wno-fatal", "--top-module",
                          "crb_counter_props_tb", "--Mdir", str(work), "-o", "tb"] + sources, ROOT)
    if result is None or result.returncode != 0:
        return False, "build failed"
    result, output = run([str(work / "tb"), "+verilator+rand+reset+2"], ROOT)
    if result is None:
        return False, output
    passed = result.returncode == 0 and re.search(r"^PASS:", output, re.M) is not None
    return passed, output.strip().splitlines()[0] if output.strip() else "no output"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--result-file", default=os.environ.get("RESULT_FILE", ""))
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    os.environ.setdefault("TMPDIR", "/tmp")

    results = []
    for task in ("prove", "cover"):
        results.append((task,) + proof(build, task))
    for name, (old, new) in MUTANTS.items():
        results.append((name,) + mutant(build, name, old, new))
    results.append(("sim_twin",) + simulation(build))

    passed = sum(1 for _, ok, _ in results if ok)
    failed = len(results) - passed
    for name, ok, note in results:
        print(f"{'PASS' if ok else 'FAIL'} formal-counter:{name}: {note}")
    line = f"{passed} passed, {failed} failed"
    print(line)
    if args.result_file:
        pathlib.Path(args.result_file).write_text(line + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    raise SystemExit(main())
