import argparse
import json
import re
import sys
from pathlib import Path

STAGES = [
    ("1_synth.odb", "netlist read"),
    ("2_floorplan.odb", "floorplan"),
    ("3_place.odb", "placement"),
    ("4_cts.odb", "clock tree"),
    ("5_1_grt.odb", "global route"),
    ("5_2_route.odb", "detailed route"),
    ("6_final.odb", "finishing"),
]
SLACKS = ["setup_WC", "hold_WC", "setup_BC", "hold_BC"]


def read_keys(path):
    keys = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 2:
            keys[fields[0]] = fields[1]
    return keys


def elapsed(path):
    text = path.read_text()
    match = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
    if not match:
        return None, None
    seconds = 0.0
    for part in match.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    return seconds, int(memory.group(1)) // 1024 if memory else None


def drc_count(unit_dir, unit):
    # the router's own count after its last iteration
    metrics = unit_dir / "logs" / "asap7" / unit / "base" / "5_2_route.json"
    if not metrics.exists():
        return None
    count = json.loads(metrics.read_text()).get("detailedroute__route__drc_errors")
    return None if count is None else int(count)


def unit_row(build, unit, time_limit):
    unit_dir = build / unit
    status_file = unit_dir / "status.txt"
    if not status_file.exists():
        return [unit] + ["-"] * 10 + ["no result"], ["no status, the flow run did not complete"]
    status = read_keys(status_file)
    results = unit_dir / "results" / "asap7" / unit / "base"
    reached = "none"
    for name, stage in STAGES:
        if (results / name).exists():
            reached = stage
    seconds, memory = elapsed(unit_dir / "flow_time.txt")
    failures = []
    flow_status = status.get("flow")
    if flow_status == "124":
        failures.append(f"stopped after {time_limit} s, last stage completed: {reached}")
    elif flow_status != "0":
        failures.append(f"flow exited with {flow_status}, last stage completed: {reached}")

    report_file = unit_dir / "pnr.rpt"
    report = read_keys(report_file) if report_file.exists() else {}
    if not report_file.exists() or "done" not in report_file.read_text().split():
        failures.append("post-route report missing or incomplete")
        report = {}
    drc = drc_count(unit_dir, unit)
    if drc is None:
        failures.append("router violation count missing")
    elif drc:
        failures.append(f"{drc} router DRC violations")
    unrouted = report.get("unrouted")
    if unrouted not in (None, "0"):
        failures.append(f"{unrouted} unrouted nets")
    for key in SLACKS:
        value = report.get(key)
        if value is None:
            continue
        if float(value) < 0:
            failures.append(f"{key.replace('_', ' ')} slack {value} ps")

    def get(key):
        return report.get(key, "-")

    routed = "-" if unrouted is None else ("yes" if unrouted == "0" else "no")
    minutes = "-" if seconds is None else f"{seconds / 60:.1f}"
    row = [unit, get("cells"), get("macros"), get("core_area"), get("utilization"), routed,
           "-" if drc is None else str(drc)] + [get(key) for key in SLACKS] + [minutes]
    # a stopped run's children are not waited for, so their memory is not counted
    if memory is not None and flow_status == "0":
        row[-1] += f" ({memory} MB)"
    return row, failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--time-limit", type=int, required=True)
    parser.add_argument("--all-units", nargs="*", default=[])
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()

    header = ["unit", "cells", "macros", "core um2", "util %", "routed", "DRC",
              "setup WC", "hold WC", "setup BC", "hold BC", "min (peak MB)"]
    rows = []
    failed = []
    passed = 0
    for unit in args.units:
        row, failures = unit_row(args.build, unit, args.time_limit)
        rows.append(row)
        failed += [f"FAIL {unit}: {failure}" for failure in failures]
        passed += not failures
    skipped = [unit for unit in args.all_units if unit not in args.units]
    for unit in skipped:
        rows.append([unit] + ["-"] * 10 + ["not attempted"])

    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(f"{len(args.units)} units run, {passed} passed, {len(skipped)} not attempted")
    for line in failed:
        print(line)
    if skipped:
        print(f"FAIL {len(skipped)} units of the design were not laid out")
    if not args.units:
        print("FAIL no unit was laid out")
    return 0


if __name__ == "__main__":
    sys.exit(main())
