#!/usr/bin/env python3
"""Cells, run time, memory and slack per unit of a bottom-up synthesis build, and the checks that combine them."""

import argparse
import json
import os
import re

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
UNCONSTRAINED = 1.0e6


def read(path):
    with open(path) as handle:
        return handle.read()


def gnu_time(path):
    text = read(path)
    seconds = 0.0
    for field in re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text).group(1).split(":"):
        seconds = seconds * 60 + float(field)
    memory = int(re.search(r"Maximum resident set size \(kbytes\): (\d+)", text).group(1))
    return seconds, memory


def own_cells(stat_path, unit, units, macros):
    """Standard cells and macros of the unit itself, child units excluded."""
    text = read(stat_path)
    section = re.search(r"^=== %s ===$(.*?)(?=^=== |\Z)" % re.escape(unit), text, re.M | re.S)
    if section is None:
        raise ValueError(f"{stat_path}: no section for {unit}")
    cells = macro_count = 0
    for line in section.group(1).splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[0].isdigit() and fields[1] != "-" and fields[2] != "cells":
            count, cell_type = int(fields[0]), fields[2]
            if cell_type.endswith("_ASAP7_75t_R"):
                cells += count
            elif cell_type in macros:
                macro_count += count
            elif cell_type not in units:
                raise ValueError(f"{stat_path}: unknown cell type {cell_type}")
    return cells, macro_count


def value(text, pattern, path):
    match = re.search(pattern, text, re.M)
    if match is None:
        raise ValueError(f"{path}: no line matching {pattern}")
    return match


def sections(text, path):
    """Bodies of the begin/end blocks of a timing report, keyed by the words after begin."""
    found = {}
    for match in re.finditer(r"^begin ([^\n]*)\n(.*?)^end \S+$", text, re.M | re.S):
        found[match.group(1).strip()] = match.group(2)
    return found


def table_rows(body):
    """Data rows of an end or summary table, the lines after the dashed rule."""
    if "No paths found." in body:
        return []
    rows = body.split("-" * 20)[-1].strip().splitlines()
    return [row.split() for row in rows if row.strip() and not row.lstrip().startswith("-")]


def arrivals(body, path):
    """Endpoint and actual arrival of every row of an end table."""
    found = {}
    for row in table_rows(body):
        if len(row) != 6 or row[-1] not in ("(MET)", "(VIOLATED)"):
            raise ValueError(f"{path}: unparsed line {' '.join(row)}")
        found[row[0]] = float(row[-3])
    return found


def through(text, blocks, path):
    """Where each feedthrough output of a port model goes, by kind of endpoint."""
    count = int(value(text, r"^through outputs (\d+)$", path).group(1))
    found = {}
    for key, body in blocks.items():
        if not key.startswith("through "):
            continue
        ends = []
        for line in body.splitlines():
            fields = line.split()
            if len(fields) != 3 or fields[0] != "reaches" or fields[1] not in ("port", "unit", "pin"):
                raise ValueError(f"{path}: unparsed line {line}")
            ends.append((fields[1], fields[2]))
        found[key.split(None, 1)[1]] = ends
    if len(found) != count:
        raise ValueError(f"{path}: {count} feedthrough outputs but {len(found)} through sections")
    return found


def timing(path, glue):
    text = read(path)
    if not re.search(r"^sta done$", text, re.M):
        raise ValueError(f"{path}: timing run did not finish")
    blocks = sections(text, path)
    report = {"slack": {}, "arrival": {}, "registered": {}, "every": {}, "glue": {}, "failing": []}
    for corner in CORNERS:
        for check in CHECKS:
            report["slack"][check, corner] = float(value(text, rf"^worst {check} {corner} (\S+)$", path).group(1))
            for row in table_rows(blocks[f"failing {check} {corner}"]):
                report["failing"].append((check, corner, float(row[-1]), row[0], row[2]))
        for check in ("max", "min"):
            rows = table_rows(blocks[f"outputs {check} {corner}"])
            report["arrival"][check, corner] = float(rows[0][-3]) if rows else None
            if glue:
                for name in ("ports_to_units", "units_to_units", "units_to_ports", "units_to_registers"):
                    rows = table_rows(blocks[f"glue {name} {check} {corner}"])
                    report["glue"][name, check, corner] = (float(rows[0][-3]), [rows[0][0]], float(rows[0][-4])) if rows else None
        registered = arrivals(blocks[f"registered max {corner}"], path)
        report["registered"][corner] = max(registered.values()) if registered else None
        report["every"][corner] = arrivals(blocks[f"every output max {corner}"], path)
    report["feedthrough"] = set(arrivals(blocks["feedthrough"], path))
    if glue:
        report["through"] = through(text, blocks, path)
    return report


def instances_in(netlist_path, unit):
    return len(re.findall(rf"^\s*{re.escape(unit)}\s", read(netlist_path), re.M))


def budgets(sdc_path):
    text = read(sdc_path)
    period = float(value(text, r"^set clk_period (\S+)$", sdc_path).group(1))
    factor = float(value(text, r"^set io_max \[expr \{\$clk_period \* (\S+)\}\]$", sdc_path).group(1))
    minimum = float(value(text, r"^set io_min (\S+)$", sdc_path).group(1))
    return period, period * factor, minimum


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--hier", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--top-timing", choices=("flat", "modules"), required=True)
    parser.add_argument("--sdc", required=True)
    args = parser.parse_args()

    period, io_max, io_min = budgets(args.sdc)
    manifest = json.loads(read(os.path.join(args.hier, "units.json")))
    variables = {}
    for line in read(os.path.join(args.hier, "units.mk")).splitlines():
        name, _, text = line.partition(":=")
        variables[name.strip()] = text.split()
    units = {entry["unit"] for entry in manifest}
    macros = set(variables["HIER_MACROS"])
    timed = set(variables["HIER_TIMED"])
    if args.top_timing == "modules":
        timed |= set(variables[f"HIER_CHILDREN_{args.top}"])

    problems = []
    rows = []
    reports = {}
    total_cells = total_macros = 0
    header = f"{'unit':36} {'inst':>4} {'cells':>8} {'macros':>6} {'synth s':>8} {'synth MB':>8} {'sta s':>6} {'sta MB':>7}"
    header += "".join(f" {check + ' ' + corner:>10}" for corner in CORNERS for check in CHECKS)
    for entry in manifest:
        unit = entry["unit"]
        base = os.path.join(args.build, unit)
        try:
            cells, macro_count = own_cells(
                os.path.join(base, "reports/asap7", unit, "base/synth_stat.txt"), unit, units, macros
            )
            synth_seconds, synth_memory = gnu_time(os.path.join(base, "synth_time.txt"))
            if unit in timed:
                sta_seconds, sta_memory = gnu_time(os.path.join(base, "sta_time.txt"))
                reports[unit] = timing(
                    os.path.join(base, "timing.rpt"), unit == args.top and args.top_timing == "modules"
                )
        except (OSError, ValueError, AttributeError, KeyError, IndexError) as error:
            problems.append(f"FAIL {unit}: {error}")
            continue
        total_cells += cells * entry["instances"]
        total_macros += macro_count * entry["instances"]
        row = f"{unit:36} {entry['instances']:4} {cells:8} {macro_count:6} {synth_seconds:8.0f} {synth_memory / 1024:8.0f}"
        if unit not in timed:
            rows.append(row + f" {'':6} {'':7}" + f" {'parent':>10}" * 4)
            continue
        report = reports[unit]
        row += f" {sta_seconds:6.0f} {sta_memory / 1024:7.0f}"
        for corner in CORNERS:
            for check in CHECKS:
                slack = report["slack"][check, corner]
                if abs(slack) >= UNCONSTRAINED:
                    problems.append(f"FAIL {unit}: no constrained {check} path at {corner}")
                    row += f" {'none':>10}"
                else:
                    row += f" {slack:10.1f}"
                    if slack < 0:
                        problems.append(f"FAIL {unit}: worst {check} {corner} {slack:.1f} ps")
        rows.append(row)

        # failing endpoints grouped by name with indices masked
        groups = {}
        for check, corner, slack, start, end in report["failing"]:
            key = (check, corner, re.sub(r"\[\d+\]", "[*]", start), re.sub(r"\[\d+\]", "[*]", end))
            count, worst = groups.get(key, (0, 0.0))
            groups[key] = (count + 1, min(worst, slack))
        for (check, corner, start, end), (count, worst) in sorted(groups.items(), key=lambda item: item[1][1]):
            problems.append(f"FAIL {unit}: {check} {corner} {count} endpoints, worst {worst:.1f} ps, {start} -> {end}")

    # the top against port models holds only if every unit output leaves early enough for the glue
    notes = []
    if args.top_timing == "modules" and args.top in reports:
        children = variables[f"HIER_CHILDREN_{args.top}"]
        glue = reports[args.top]["glue"]

        # the registered figure covers every output that no input reaches
        for child in children:
            if child not in reports:
                continue
            report = reports[child]
            for corner in CORNERS:
                every = report["every"][corner]
                registered = report["registered"][corner]
                latest = report["arrival"]["max", corner]
                if latest is not None and (not every or abs(max(every.values()) - latest) > 0.005):
                    problems.append(f"FAIL {child}: the outputs at {corner} do not agree with the latest output arrival")
                late = [
                    (arrival, output)
                    for output, arrival in every.items()
                    if output not in report["feedthrough"] and (registered is None or arrival > registered + 0.005)
                ]
                if late:
                    arrival, output = max(late)
                    problems.append(
                        f"FAIL {child}: {len(late)} outputs that no input reaches arrive after every registered output "
                        f"at {corner}, worst {output} at {arrival:.1f} ps"
                    )

        # a feedthrough output may go to block outputs only
        expected = 0
        for child in children:
            if child in reports:
                expected += len(reports[child]["feedthrough"]) * instances_in(
                    os.path.join(args.build, args.top, "netlist.v"), child
                )
        ends = reports[args.top]["through"]
        if len(ends) != expected:
            problems.append(f"FAIL {args.top}: {len(ends)} feedthrough outputs in the port models, {expected} in the reports")
        for output, reached in sorted(ends.items()):
            for kind, name in reached:
                if kind != "port":
                    problems.append(f"FAIL {args.top}: feedthrough output {output} reaches {name}, not only block outputs")
            ports = [name for kind, name in reached if kind == "port"]
            notes.append(f"{args.top}: feedthrough output {output} goes to {', '.join(ports) if ports else 'no endpoint'}")

        for corner in CORNERS:
            known = [reports[child]["arrival"]["max", corner] for child in children if child in reports]
            known = [arrival for arrival in known if arrival is not None]
            latest = max(known) if len(known) == len(children) else None
            registered_arrivals = [reports[child]["registered"][corner] for child in children if child in reports]
            registered_arrivals = [arrival for arrival in registered_arrivals if arrival is not None]
            latest_registered = max(registered_arrivals) if registered_arrivals else None
            early = [reports[child]["arrival"]["min", corner] for child in children if child in reports]
            early = [arrival for arrival in early if arrival is not None]
            if latest is None:
                problems.append(f"FAIL {args.top}: output arrival missing for a child at {corner}")
                continue
            checks = [
                ("units_to_units", latest_registered, io_max, "registered unit output and glue within the input budget"),
                ("units_to_registers", latest_registered, None, "registered unit output and glue within the glue register setup"),
                ("units_to_ports", latest, period - io_max, "unit output and glue within the output budget"),
                ("ports_to_units", 0.0, io_max, "block input and glue within the unit input budget"),
            ]
            for name, launch, limit, meaning in checks:
                entry = glue[name, "max", corner]
                if entry is None:
                    notes.append(f"{args.top} {corner}: no {name} path")
                    continue
                if launch is None:
                    problems.append(f"FAIL {args.top} {corner}: {name} paths but no registered output arrival of a child")
                    continue
                if limit is None:
                    limit = entry[2]
                arrival = launch + entry[0]
                line = f"{args.top} {corner}: {meaning}, {arrival:.1f} <= {limit:.1f} ps ({' -> '.join(entry[1])})"
                if arrival > limit:
                    problems.append("FAIL " + line)
                else:
                    notes.append(line)
            if early and min(early) < io_min:
                problems.append(f"FAIL {args.top} {corner}: unit output leaves at {min(early):.1f} ps, before the hold budget")
        for child in children:
            if child in reports and reports[child]["feedthrough"]:
                notes.append(f"{child}: {len(reports[child]['feedthrough'])} outputs reached from inputs without a register")

    print(header)
    print("\n".join(rows))
    print(f"total standard cells {total_cells}, macros {total_macros}, over {len(manifest)} units")
    print("\n".join(notes))
    print("\n".join(problems) if problems else "all units met setup and hold at WC and BC")


if __name__ == "__main__":
    main()
