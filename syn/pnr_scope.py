#!/usr/bin/env python3
"""Standard cells of every unit with the units below it, from the synthesis statistics, and the units that make pnr lays out."""

import argparse
import json
import os
import re
import sys


def unit_cells(stat_path, unit, units, macros):
    """Standard cells and macros of the unit itself, and the instances of each unit it contains."""
    with open(stat_path) as handle:
        text = handle.read()
    section = re.search(r"^=== %s ===$(.*?)(?=^=== |\Z)" % re.escape(unit), text, re.M | re.S)
    if section is None:
        raise ValueError(f"{stat_path}: no section for {unit}")
    cells = macro_count = 0
    children = {}
    for line in section.group(1).splitlines():
        fields = line.split()
        if len(fields) != 3 or not fields[0].isdigit() or fields[2] == "cells":
            continue
        count, cell_type = int(fields[0]), fields[2]
        if cell_type in units:
            children[cell_type] = children.get(cell_type, 0) + count
        elif cell_type.endswith("_ASAP7_75t_R"):
            cells += count
        elif cell_type in macros:
            macro_count += count
        elif fields[1] != "-":
            raise ValueError(f"{stat_path}: unknown cell type {cell_type}")
    return cells, macro_count, children


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--hier", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--max-cells", type=int, required=True)
    parser.add_argument("--cut", nargs="*", default=[], help="parent:child, child instances removed from the parent's layout")
    parser.add_argument("--out", required=True, help="scope.json and scope.mk are written here")
    args = parser.parse_args()

    with open(os.path.join(args.hier, "units.json")) as handle:
        manifest = json.load(handle)
    with open(os.path.join(args.hier, "units.mk")) as handle:
        macros = set(next(line for line in handle if line.startswith("HIER_MACROS")).split(":=")[1].split())
    units = {entry["unit"]: entry for entry in manifest}

    own = {}
    for unit in units:
        stat = os.path.join(args.build, unit, "reports/asap7", unit, "base/synth_stat.txt")
        own[unit] = unit_cells(stat, unit, units, macros)
        missing = set(own[unit][2]) ^ set(units[unit]["children"])
        if missing:
            sys.exit(f"pnr_scope: {unit}: netlist and split disagree on the units below it: {' '.join(sorted(missing))}")

    totals = {}

    def total(unit, removed=()):
        key = (unit, removed)
        if key not in totals:
            cells, macro_count, children = own[unit]
            for child, count in children.items():
                if units[child]["definition"] in removed:
                    continue
                child_cells, child_macros = total(child)
                cells += count * child_cells
                macro_count += count * child_macros
            totals[key] = (cells, macro_count)
        return totals[key]

    def below(unit, removed=()):
        result = []
        for child in sorted(own[unit][2]):
            if units[child]["definition"] not in removed:
                for name in [child] + below(child):
                    if name not in result:
                        result.append(name)
        return result

    # a unit of one macro and nothing else is no layout unit: its pins are placed, routed and timed
    # inside every unit that holds it, and alone it leaves hold repair no buffer budget
    def macro_only(unit):
        cells, macro_count, children = own[unit]
        return cells == 0 and not children and macro_count == 1

    entries = []
    for unit, entry in units.items():
        cells, macro_count = total(unit)
        entries.append(
            dict(unit=unit, definition=entry["definition"], cells=cells, macros=macro_count,
                 scope=cells <= args.max_cells and not macro_only(unit), macro_only=macro_only(unit),
                 macro_kind=entry["macros"][0] if macro_only(unit) and entry.get("macros") else None,
                 removed=[], below=below(unit))
        )

    # units laid out above the limit without some of their children
    for pair in args.cut:
        parent, _, child = pair.partition(":")
        parents = [unit for unit, entry in units.items() if entry["definition"] == parent]
        if not parents or not any(entry["definition"] == child for entry in units.values()):
            sys.exit(f"pnr_scope: no unit for {pair}")
        for unit in parents:
            removed = sorted(name for name in own[unit][2] if units[name]["definition"] == child)
            if not removed:
                sys.exit(f"pnr_scope: {unit} has no instance of {child}")
            entry = next(item for item in entries if item["unit"] == unit)
            if entry["scope"]:
                continue
            cells, macro_count = total(unit, (child,))
            entry.update(cells=cells, macros=macro_count, scope=True, removed=removed, below=below(unit, (child,)),
                         full_cells=entry["cells"])

    # the units in scope that lay out each macro-only unit
    for entry in entries:
        if entry["macro_only"]:
            entry["held_by"] = sorted(item["unit"] for item in entries if item["scope"] and entry["unit"] in item["below"])

    # largest first, so that no long run is left at the tail
    entries.sort(key=lambda item: (-item["cells"], item["unit"]))
    with open(os.path.join(args.out, "scope.json.tmp"), "w") as handle:
        json.dump(dict(max_cells=args.max_cells, units=entries), handle, indent=1)
        handle.write("\n")
    lines = ["PNR_SCOPE := " + " ".join(item["unit"] for item in entries if item["scope"])]
    for item in entries:
        if item["scope"]:
            lines.append(f"PNR_REMOVE_{item['unit']} := {' '.join(item['removed'])}")
    with open(os.path.join(args.out, "scope.mk.tmp"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # replaced only when changed, so that make does not start over
    for name in ("scope.json", "scope.mk"):
        path = os.path.join(args.out, name)
        with open(path + ".tmp") as handle:
            text = handle.read()
        if os.path.exists(path):
            with open(path) as handle:
                if handle.read() == text:
                    os.remove(path + ".tmp")
                    continue
        os.replace(path + ".tmp", path)


if __name__ == "__main__":
    main()
