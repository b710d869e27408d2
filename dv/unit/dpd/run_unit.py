#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import subprocess
import sys

TIME_LIMIT = 600


def known_issues(path, suite):
    issues = {}
    if not os.path.exists(path):
        return issues
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split("|", 2)
            if len(fields) == 3 and fields[0] == "test" and fields[1].startswith(suite + ":"):
                issues[fields[1][len(suite) + 1:]] = fields[2]
    return issues


def run_one(binary, name, seed):
    test = name.split(".")[1]
    try:
        result = subprocess.run([binary, "--test", test, "--seed", str(seed)],
                                capture_output=True, text=True, timeout=TIME_LIMIT, check=False)
    except subprocess.TimeoutExpired:
        return name, False, f"time-out after {TIME_LIMIT} s"
    verdict = None
    for line in result.stdout.splitlines():
        words = line.split()
        if len(words) < 2 or words[1].rstrip(":") != name:
            continue
        if words[0] == "PASS":
            verdict = (True, line.split(" ", 2)[2] if len(words) > 2 else "")
        elif words[0] == "FAIL":
            verdict = (False, line.split(": ", 1)[-1])
    if verdict is None:
        lines = (result.stdout + result.stderr).strip().splitlines()
        tail = next((line for line in lines if "Error" in line), lines[-1] if lines else "no output")
        return name, False, f"no result line, exit {result.returncode}: {tail}"
    if verdict[0] and result.returncode != 0:
        return name, False, f"exit {result.returncode} after a pass"
    return name, verdict[0], verdict[1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("binaries", nargs="+")
    parser.add_argument("--suite", default="dpd-unit")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--result-file", default=os.environ.get("RESULT_FILE", ""))
    args = parser.parse_args()

    issues = known_issues(args.known, args.suite)
    jobs = []
    failed_builds = []
    for binary in args.binaries:
        if not os.access(binary, os.X_OK):
            failed_builds.append(binary)
            continue
        listing = subprocess.run([binary, "--list"], capture_output=True, text=True, check=False)
        names = listing.stdout.split()
        if listing.returncode != 0 or not names:
            failed_builds.append(binary)
            continue
        jobs += [(binary, name) for name in names]

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda job: run_one(job[0], job[1], args.seed), jobs))

    passed = failed = 0
    known = []
    for binary in failed_builds:
        print(f"FAIL {binary}: missing or does not list its tests")
        failed += 1
    for name, ok, message in results:
        if ok:
            print(f"PASS {name} {message}".rstrip())
            passed += 1
            if name in issues:
                print(f"NOTE {name} passes but is listed as a known issue")
        elif name in issues:
            print(f"KNOWN {name}: {message} ({issues[name]})")
            known.append(name)
        else:
            print(f"FAIL {name}: {message}")
            failed += 1

    summary = f"{passed} passed, {failed} failed"
    if known:
        summary += f" (known issues: {', '.join(known)})"
    print(summary)
    if args.result_file:
        with open(args.result_file, "w", encoding="utf-8") as handle:
            handle.write(summary + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
