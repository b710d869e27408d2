#!/usr/bin/env python3
import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0
# decision arms, whichever point type Verilator 5.052 files them under
ARMS = ("if", "elsif", "else", "case", "cond_then", "cond_else")
RESULT_LINE = re.compile(r"^(\d+) passed, (\d+) failed")


class ReportError(Exception):
    pass


def parse_key(key):
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        name, separator, value = item.partition("\x02")
        if not separator:
            raise ReportError(f"field without a value in coverage key {key!r}")
        fields[name] = value
    for name in ("f", "l", "t", "page"):
        if name not in fields:
            raise ReportError(f"coverage key without '{name}': {key!r}")
    return fields


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("# SystemC::Coverage"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line {line[:80]!r}")
            points.append((parse_key(match.group(1)), int(match.group(2))))
    return points


def synthesis_off_lines(path):
    lines = set()
    depth = 0
    region = None
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            word = text.strip().split()[0] if text.strip() else ""
            if word in ("`ifdef", "`ifndef"):
                depth += 1
                if region is None and text.split()[:2] == ["`ifndef", "SYNTHESIS"]:
                    region = depth
            elif word in ("`else", "`elsif") and region == depth:
                lines.add(number)
                region = None
            elif word == "`endif":
                if region == depth:
                    lines.add(number)
                    region = None
                depth -= 1
            if region is not None:
                lines.add(number)
    return lines


def span_lines(span):
    lines = []
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def read_exclusions(path):
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            words = line.split(None, 2)
            if len(words) < 3 or not words[2].strip():
                raise ReportError(f"{path}:{number}: an exclusion needs a file, a line range and a reason")
            pattern, span, reason = words[0], words[1], words[2].strip()
            if span not in ("all", "synthesis-off") and not re.fullmatch(r"\d+(-\d+)?", span):
                raise ReportError(f"{path}:{number}: line range {span!r} is not N, N-M, all or synthesis-off")
            files = [name for name in sorted(glob.glob("rtl/**/*.sv", recursive=True)) if fnmatch.fnmatch(name, pattern)]
            if not files:
                raise ReportError(f"{path}:{number}: {pattern} names no file")
            if re.fullmatch(r"\d+(-\d+)?", span):
                first, _, last = span.partition("-")
                first, last = int(first), int(last or first)
                for name in files:
                    with open(name, encoding="utf-8", errors="replace") as source:
                        length = sum(1 for _ in source)
                    if first > last or last > length:
                        raise ReportError(f"{path}:{number}: lines {span} outside {name} ({length} lines)")
            entries.append({"line": number, "pattern": pattern, "span": span, "reason": reason,
                            "files": files, "points": 0, "offlines": {}})
    return entries


def excluded_by(entries, point):
    name, line = point["f"], int(point["l"])
    for entry in entries:
        if name not in entry["files"]:
            continue
        span = entry["span"]
        if span == "all":
            return entry
        if span == "synthesis-off":
            if name not in entry["offlines"]:
                entry["offlines"][name] = synthesis_off_lines(name)
            if line in entry["offlines"][name]:
                return entry
            continue
        first, _, last = span.partition("-")
        if int(first) <= line <= int(last or first):
            return entry
    return None


def tool_summary(path, annotate):
    result = subprocess.run(["verilator_coverage", "--annotate", annotate, "--annotate-all", "--annotate-min", "1", path],
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise ReportError(f"verilator_coverage --annotate failed: {result.stderr.strip()[:200]}")
    summary = {}
    for line in result.stdout.splitlines():
        match = re.match(r"^\s+(line|branch|user)\s+:\s+[\d.]+%\s+\(\s*(\d+)/\s*(\d+)\)", line)
        if match:
            summary[match.group(1)] = (int(match.group(2)), int(match.group(3)))
        match = re.match(r"^\s+lines with all attached points covered\s+:\s+([\d.]+)%\s+\(\s*(\d+)/\s*(\d+)\)", line)
        if match:
            summary["source lines"] = (int(match.group(2)), int(match.group(3)))
    for kind in ("line", "branch", "source lines"):
        if kind not in summary:
            raise ReportError(f"no {kind} figure in the verilator_coverage summary")
    return summary


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    return f"{percent(hit, total):5.1f}% ({hit}/{total})" if total else "   -- (0/0)"


def main():
    args = parse_args()
    try:
        return measure(args)
    except (ReportError, OSError) as error:
        print(f"coverage: {error}")
        return finish([(f"coverage data read and summarized ({error})", False)], [], args)


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--suites", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--known-issues", required=True)
    parser.add_argument("--result-file", default="")
    return parser.parse_args()


def measure(args):
    checks = []
    report = []

    # suites
    data_files = []
    report.append("suite         tests                      data files")
    for suite in args.suites.split():
        files = sorted(glob.glob(os.path.join(args.data, suite, "*.dat")))
        data_files += files
        result = ""
        result_path = os.path.join(args.runs, suite + ".txt")
        if os.path.exists(result_path):
            with open(result_path, encoding="utf-8") as handle:
                result = handle.readline().strip()
        match = RESULT_LINE.match(result)
        ok = bool(match) and int(match.group(2)) == 0 and bool(files)
        if not match:
            result = "no result line"
        checks.append((f"suite {suite} ran under coverage with no failure", ok))
        report.append(f"{suite:13s} {result[:26]:26s} {len(files):10d}")
    report.append("")

    if not data_files:
        raise ReportError("no coverage data")
    os.makedirs(args.work, exist_ok=True)
    merged = os.path.join(args.work, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + data_files,
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise ReportError(f"verilator_coverage --write failed: {result.stderr.strip()[:200]}")

    entries = read_exclusions(args.exclusions)

    # one point per source location, summed over instances, parameter sets and builds
    points = {}
    modules = {}
    covers = {}
    for fields, count in read_points(merged):
        name = os.path.relpath(fields["f"]) if os.path.isabs(fields["f"]) else os.path.normpath(fields["f"])
        if not name.startswith("rtl/"):
            continue
        fields["f"] = name
        # specialized modules carry their parameters after a double underscore
        module = fields["page"].split("/", 1)[-1].split("__", 1)[0]
        modules.setdefault(name, module)
        if fields["t"] == "user":
            key = (name, fields.get("o", ""))
            covers.setdefault(key, {"module": module, "line": int(fields["l"]), "count": 0})
            covers[key]["count"] += count
            continue
        entry = excluded_by(entries, fields)
        location = (name, int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""),
                    fields.get("S", ""))
        if entry is not None:
            entry["points"] += 1
            modules.setdefault(name, module)
            continue
        points[location] = points.get(location, 0) + count

    # the same points through verilator_coverage, for its own summary and annotated sources
    filtered = os.path.join(args.work, "filtered.dat")
    with open(filtered, "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for (name, line, column, kind, comment, span), count in sorted(points.items()):
            module = modules[name]
            key = (f"\x01f\x02{name}\x01l\x02{line}\x01n\x02{column}\x01t\x02{kind}"
                   f"\x01page\x02v_{kind}/{module}\x01o\x02{comment}\x01S\x02{span}\x01h\x02{module}")
            handle.write(f"C '{key}' {count}\n")
    summary = tool_summary(filtered, os.path.join(args.work, "annotate"))

    # per module: source lines and decision arms
    table = {}
    attached = {}
    for (name, line, column, kind, comment, span), count in points.items():
        row = table.setdefault(name, {"line": [0, 0], "branch": [0, 0], "user": [0, 0], "missed": [],
                                      "raw line": [0, 0], "raw branch": [0, 0]})
        if kind == "user":
            row["user"][1] += 1
            row["user"][0] += bool(count)
            if not count:
                row["missed"].append((line, kind, comment, span))
            continue
        if kind not in ("line", "branch"):
            raise ReportError(f"unknown point type {kind} at {name}:{line}")
        row["raw " + kind][1] += 1
        row["raw " + kind][0] += bool(count)
        if comment in ARMS:
            row["branch"][1] += 1
            row["branch"][0] += bool(count)
        elif comment != "block":
            raise ReportError(f"unknown point comment {comment!r} at {name}:{line}")
        if not count:
            row["missed"].append((line, kind, comment, span))
        # an arm with no statements of its own is shown on its decision line
        for source_line in span_lines(span) or [line]:
            attached.setdefault((name, source_line), []).append(count)
    for (name, source_line), counts in attached.items():
        table[name]["line"][1] += 1
        table[name]["line"][0] += all(counts)

    totals = {kind: [sum(row[kind][0] for row in table.values()), sum(row[kind][1] for row in table.values())]
              for kind in ("line", "branch", "user", "raw line", "raw branch")}
    for kind, tool in (("raw line", "line"), ("raw branch", "branch"), ("line", "source lines")):
        if tuple(totals[kind]) != summary.get(tool):
            checks.append((f"{kind} points agree with verilator_coverage ({totals[kind]} against {summary.get(tool)})",
                           False))

    report.append("module                          file                                        lines                branches")
    below = []
    for name in sorted(table):
        row = table[name]
        report.append(f"{modules[name]:31s} {name:43s} {figure(*row['line']):20s} {figure(*row['branch'])}")
        if percent(*row["line"]) < TARGET or percent(*row["branch"]) < TARGET:
            below.append(name)
    report.append(f"{'total':31s} {'':43s} {figure(*totals['line']):20s} {figure(*totals['branch'])}")
    report.append(f"verilator_coverage summary of the same points: line type {figure(*summary['line'])}, "
                  f"branch type {figure(*summary['branch'])}")
    report.append("")

    # files that hold a module but gave no point
    unmeasured = []
    for name in sorted(glob.glob("rtl/**/*.sv", recursive=True)):
        with open(name, encoding="utf-8", errors="replace") as handle:
            if not re.search(r"^\s*module\s", handle.read(), re.M):
                continue
        if name in modules:
            continue
        entry = next((entry for entry in entries if entry["span"] == "all" and name in entry["files"]), None)
        if entry is None:
            unmeasured.append(name)
    if unmeasured:
        report.append("modules with no point in any build and no exclusion: " + ", ".join(unmeasured))
        report.append("")

    report.append("exclusions (file, lines, points removed, reason)")
    for entry in entries:
        report.append(f"  {entry['pattern']} {entry['span']} {entry['points']}: {entry['reason']}")
        if re.fullmatch(r"\d+(-\d+)?", entry["span"]) and entry["points"] == 0:
            checks.append((f"exclusion {entry['pattern']} {entry['span']} removes a point", False))
    report.append("")

    # Verilator 5.052 drops the count of an arm that leaves its function with return
    returns = 0
    with open(os.path.join(args.work, "uncovered.txt"), "w", encoding="utf-8") as handle:
        for name in sorted(table):
            with open(name, encoding="utf-8", errors="replace") as source:
                text = source.read().split("\n")
            for line, kind, comment, span in sorted(table[name]["missed"]):
                note = ""
                if comment in ARMS and any(re.search(r"\breturn\b", text[number - 1])
                                           for number in span_lines(span) if number <= len(text)):
                    note = " (arm ends in return, never counted by Verilator 5.052)"
                    returns += 1
                handle.write(f"{name}:{line} {kind} {comment}{note}\n")
    if below:
        report.append("below the target")
        for name in below:
            row = table[name]
            report.append(f"  {name}: lines {figure(*row['line'])}, branches {figure(*row['branch'])}")
        report.append("")
    report.append(f"every point never reached is listed in {os.path.join(args.work, 'uncovered.txt')}; "
                  f"{returns} of them are arms that end in return, which Verilator 5.052 never counts")
    report.append("")

    checks.append((f"line coverage {figure(*totals['line'])} at least {TARGET:.0f}%",
                   percent(*totals["line"]) >= TARGET))
    checks.append((f"branch coverage {figure(*totals['branch'])} at least {TARGET:.0f}%",
                   percent(*totals["branch"]) >= TARGET))
    checks += cover_points(covers, data_files, args, report)
    checks.append((f"every module measured or excluded ({len(unmeasured)} not)", not unmeasured))
    return finish(checks, report, args)


def read_plan(path):
    """Labels and modules of the Cover points table of the verification chapter."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    start = None
    for number in range(len(lines) - 1):
        if lines[number].strip() == "Cover points" and re.fullmatch(r"[~^=-]+", lines[number + 1].strip() or "x"):
            start = number + 2
            break
    if start is None:
        raise ReportError(f"{path} has no Cover points section")
    plan = {}
    row = None
    for line in lines[start:]:
        if re.fullmatch(r"[~^=-]{4,}", line.strip()):
            break
        match = re.match(r"^   \* - (.*)$", line)
        if match:
            row = [match.group(1).strip()]
            label = re.fullmatch(r"``(c_\w+)``", row[0])
            if label is None:
                if row[0] != "Cover point":
                    raise ReportError(f"{path}: cover point cell {row[0]!r} is not a label")
                row = None
                continue
            plan[label.group(1)] = None
            continue
        match = re.match(r"^     - (.*)$", line)
        if match and row is not None:
            row.append(match.group(1).strip())
            if len(row) == 2:
                module = re.fullmatch(r"``(crb_\w+)``", row[1])
                if module is None:
                    raise ReportError(f"{path}: module cell {row[1]!r} of {row[0]} is not a module name")
                plan[re.fullmatch(r"``(c_\w+)``", row[0]).group(1)] = module.group(1)
    if not plan:
        raise ReportError(f"{path}: the Cover points table lists no cover point")
    missing = [label for label, module in plan.items() if module is None]
    if missing:
        raise ReportError(f"{path}: no module given for {', '.join(missing)}")
    return plan


def read_known_covers(path):
    known = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            fields = line.rstrip("\n").split("|")
            if len(fields) >= 3 and fields[0] == "cover":
                known[fields[1]] = fields[2]
    return known


def cover_hits(data_files):
    """Tests that reached each cover point, from the file of every model."""
    hits = {}
    for path in data_files:
        run = os.path.basename(path)[len("cov_"):-len(".dat")].rsplit("_", 2)[0]
        suite = os.path.basename(os.path.dirname(path))
        with open(path, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                if "\x01t\x02user\x01" not in line:
                    continue
                match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
                if not match:
                    raise ReportError(f"{path}: unparsed line {line[:80]!r}")
                fields = parse_key(match.group(1))
                if int(match.group(2)) == 0:
                    continue
                name = os.path.relpath(fields["f"]) if os.path.isabs(fields["f"]) else os.path.normpath(fields["f"])
                hits.setdefault((name, fields.get("o", "")), set()).add(
                    f"{suite}:{run}" if run else suite)
    return hits


def cover_points(covers, data_files, args, report):
    checks = []
    plan = read_plan(args.plan)
    known = read_known_covers(args.known_issues)
    hits = cover_hits(data_files)
    found = {}
    for (name, label), point in sorted(covers.items()):
        if label in found:
            checks.append((f"cover point {label} is defined once ({found[label]} and {name})", False))
        found[label] = name
        if not re.fullmatch(r"c_\w+", label):
            checks.append((f"cover property at {name}:{point['line']} has a label c_...", False))
    report.append("cover point                      module                    count  reached by")
    reached = 0
    for label in plan:
        name = found.get(label)
        if name is None:
            checks.append((f"cover point {label} of the test plan found in the coverage data", False))
            report.append(f"{label:32s} {plan[label]:25s}     --  not in the coverage data")
            continue
        point = covers[(name, label)]
        if point["module"] != plan[label]:
            checks.append((f"cover point {label} is in {plan[label]}, as the test plan says ({point['module']})",
                           False))
        runs = sorted(hits.get((name, label), set()))
        shown = ", ".join(runs[:4]) + (f" and {len(runs) - 4} more" if len(runs) > 4 else "")
        if point["count"]:
            reached += 1
            if label in known:
                checks.append((f"cover point {label} is reached, so its known-issues entry must go", False))
        elif label in known:
            shown = f"never (known issue: {known[label]})"
        else:
            shown = "never"
            checks.append((f"cover point {label} reached", False))
        report.append(f"{label:32s} {point['module']:25s} {point['count']:6d}  {shown}")
    for label in sorted(set(known) - set(plan)):
        checks.append((f"known-issues entry cover|{label} names a cover point of the test plan", False))
    for label, name in sorted(found.items()):
        if label not in plan:
            checks.append((f"cover point {label} ({name}) is listed in the test plan", False))
    report.append("")
    listed_known = sum(1 for label in plan if label in known and label in found and not covers[(found[label], label)]["count"])
    checks.append((f"cover points reached {reached} of {len(plan)}"
                   + (f", {listed_known} listed as known issues" if listed_known else ""),
                   reached + listed_known == len(plan) and reached > 0))
    return checks


def finish(checks, report, args):
    passed = sum(1 for _, ok in checks if ok)
    failed = len(checks) - passed
    report.append("checks")
    report += [f"  {'PASS' if ok else 'FAIL'} {text}" for text, ok in checks]
    line = f"{passed} passed, {failed} failed"
    report.append(line)
    text = "\n".join(report) + "\n"
    print(text, end="")
    os.makedirs(args.work, exist_ok=True)
    with open(os.path.join(args.work, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write(text)
    if args.result_file:
        with open(args.result_file, "w", encoding="utf-8") as handle:
            handle.write(line + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
