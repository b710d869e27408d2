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
MACRO_HOLD = ["register_macro_hold_WC", "register_macro_hold_BC", "macro_hold_WC", "macro_hold_BC"]


def read_keys(path):
    keys = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) >= 2:
            keys.setdefault(fields[0], fields[1])
    return keys


def elapsed(path):
    if not path.exists():
        return None, None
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


def run_row(build, entry, abstract):
    unit = entry["unit"]
    unit_dir = build / unit
    status_file = unit_dir / "status.txt"
    if not status_file.exists():
        return ([unit, entry["mode"], entry["layer"]] + ["-"] * 10 + ["not laid out"],
                ["not laid out (no completed flow run)"], None)
    status = read_keys(status_file)
    if status.get("flow") == "blocked":
        missing = status_file.read_text().split("missing", 1)[-1].split()
        return ([unit, entry["mode"], entry["layer"]] + ["-"] * 10 + ["not started"],
                [f"not started, no abstract of its child blocks ({' '.join(missing) or '?'})"], None)
    results = unit_dir / "results" / "asap7" / unit / "base"
    reached = "none"
    for name, stage in STAGES:
        if (results / name).exists():
            reached = stage
    seconds, memory = elapsed(unit_dir / "flow_time.txt")
    failures = []
    flow_status = status.get("flow")
    if flow_status == "124":
        ran = "?" if seconds is None else f"{seconds / 60:.1f}"
        failures.append(f"stopped after {ran} min (limit {status.get('limit', '?')} s), last stage completed: {reached}")
    elif flow_status != "0":
        failures.append(f"flow exited with {flow_status}, last stage completed: {reached}")
    if abstract:
        views = [unit + ".lef", unit + "_WC.lib", unit + "_BC.lib"]
        absent = [view for view in views if not (results / view).exists()]
        if absent:
            failures.append(f"abstract missing ({' '.join(absent)})")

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
    if report and unrouted is None:
        failures.append("unrouted net count missing from the report")
    elif unrouted not in (None, "0"):
        failures.append(f"{unrouted} unrouted nets")
    for key in SLACKS:
        value = report.get(key)
        if value is None:
            if report:
                failures.append(f"{key.replace('_', ' ')} slack missing from the report")
            continue
        try:
            number = float(value)
        except ValueError:
            failures.append(f"{key.replace('_', ' ')} slack unreadable ({value})")
            continue
        if not number > 0:
            failures.append(f"{key.replace('_', ' ')} slack {value} ps")

    def get(key):
        return report.get(key, "-")

    routed = "-" if unrouted is None else ("yes" if unrouted == "0" else "no")
    minutes = "-" if seconds is None else f"{seconds / 60:.1f}"
    row = [unit, entry["mode"], entry["layer"], get("cells"), get("macros"), get("core_area"), get("utilization"),
           routed, "-" if drc is None else str(drc)] + [get(key) for key in SLACKS] + [minutes]
    # a stopped run's children are not waited for, so their memory is not counted
    if memory is not None and flow_status == "0":
        row[-1] += f" ({memory} MB)"
    if flow_status != "0":
        row[-1] += f" ({'stopped' if flow_status == '124' else 'failed'} after {reached})"
    macro_hold = [report.get(key, "-") for key in MACRO_HOLD] if report.get("macro_hold_WC") else None
    return row, failures, macro_hold


def print_table(header, rows):
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--scope", type=Path, required=True)
    args = parser.parse_args()
    if not args.scope.exists():
        print(f"FAIL no layout scope ({args.scope}), run make pnr")
        return 0
    scope = json.loads(args.scope.read_text())
    runs = scope["runs"]
    abstracts = {block for entry in runs for block in entry["blocks"]}

    header = ["run", "layout", "top", "cells", "macros", "core um2", "util %", "routed", "DRC",
              "setup WC", "hold WC", "setup BC", "hold BC", "min (peak MB)"]
    rows = []
    cover_rows = []
    failed = []
    macro_rows = []
    passed = set()
    for entry in runs:
        row, failures, macro_hold = run_row(args.build, entry, entry["unit"] in abstracts)
        rows.append(row)
        failed += [f"FAIL {entry['unit']}: {failure}" for failure in failures]
        if not failures:
            passed.add(entry["unit"])
        blocks = ", ".join(f"{count} x {block}" for block, count in entry["blocks"].items())
        cover_rows.append([entry["unit"], entry["total_cells"], ", ".join(entry["covers"]), blocks or "-"])
        if macro_hold:
            macro_rows.append([entry["unit"]] + macro_hold)
    print_table(header, rows)
    print(f"{len(runs)} layout runs (whole up to {scope['whole_cells']} cells with the units below, otherwise "
          f"with child blocks), {len(passed)} passed")
    print()
    print_table(["run", "cells below", "units laid out in the run", "child blocks"], cover_rows)

    covering = {}
    for entry in runs:
        for unit in entry["covers"]:
            covering.setdefault(unit, []).append(entry["unit"])
    units = [entry["unit"] for entry in scope["units"]]
    good = [unit for unit in units if covering.get(unit) and all(run in passed for run in covering[unit])]
    print(f"{len(units)} units in the design, {len(good)} of them laid out in passing runs only")
    for unit in units:
        if unit not in covering:
            failed.append(f"FAIL {unit}: no layout run covers this unit")
    if macro_rows:
        print()
        print("worst hold slack at macro and block input pins in ps, from registers and from any startpoint")
        print_table(["run", "register WC", "register BC", "any WC", "any BC"], macro_rows)
    for line in failed:
        print(line)
    if not runs:
        print("FAIL no layout run")
    return 0


if __name__ == "__main__":
    sys.exit(main())
