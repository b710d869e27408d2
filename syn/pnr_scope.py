#!/usr/bin/env python3
"""Standard cells of every unit with the units below it, from the synthesis statistics, the units that make pnr
lays out, and the core area of each."""

import argparse
import json
import math
import os
import re
import sys


def unit_cells(stat_path, unit, units, macros):
    """Standard cells, their area and the macros of the unit itself, the instances of each unit it contains, and
    its port bits."""
    with open(stat_path) as handle:
        text = handle.read()
    section = re.search(r"^=== %s ===$(.*?)(?=^=== |\Z)" % re.escape(unit), text, re.M | re.S)
    if section is None:
        raise ValueError(f"{stat_path}: no section for {unit}")
    cells = 0
    area = 0.0
    kinds = {}
    children = {}
    port_bits = None
    for line in section.group(1).splitlines():
        fields = line.split()
        if fields[1:] == ["-", "port", "bits"] and fields[0].isdigit():
            port_bits = int(fields[0])
            continue
        if len(fields) != 3 or not fields[0].isdigit() or fields[2] == "cells":
            continue
        count, cell_type = int(fields[0]), fields[2]
        if cell_type in units:
            children[cell_type] = children.get(cell_type, 0) + count
        elif cell_type.endswith("_ASAP7_75t_R"):
            cells += count
            area += float(fields[1])
        elif cell_type in macros:
            kinds[cell_type] = kinds.get(cell_type, 0) + count
        elif fields[1] != "-":
            raise ValueError(f"{stat_path}: unknown cell type {cell_type}")
    if port_bits is None:
        raise ValueError(f"{stat_path}: no port bit count for {unit}")
    return dict(cells=cells, area=area, kinds=kinds, children=children, port_bits=port_bits)


def macro_size(lef_dir, macro):
    with open(os.path.join(lef_dir, macro + ".lef")) as handle:
        match = re.search(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;", handle.read(), re.M)
    if match is None:
        raise ValueError(f"{lef_dir}: no SIZE for {macro}")
    return float(match.group(1)), float(match.group(2))


def shelves_fit(side, blocks):
    """Blocks packed in rows across a square core of the given side, tallest first, without rotation."""
    height = width = row = 0.0
    for block_width, block_height in sorted(blocks, key=lambda block: (-block[1], -block[0])):
        if block_width > side or block_height > side:
            return False
        if width + block_width > side:
            height += row
            width = row = 0.0
        width += block_width
        row = max(row, block_height)
    return height + row <= side


def core_side(area, kinds, pins, sizes, args):
    """Side of the square core: cells and port buffers at the target utilization beside the macros with their halos
    and channel, at least the packed macros, and at least the perimeter that the pins need."""
    margin = 2 * args.macro_halo + args.macro_channel
    blocks = [(sizes[kind][0] + margin, sizes[kind][1] + margin) for kind, count in kinds.items() for _ in range(count)]
    need = (area + pins * args.port_buffer_area) / (args.utilization / 100) + sum(width * height for width, height in blocks)
    side = math.sqrt(need)
    side = max(side, pins * args.pin_pitch * args.pin_room / 4)
    while blocks and not shelves_fit(side, blocks):
        side += 1.0
    return side


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--hier", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--max-cells", type=int, required=True)
    parser.add_argument("--cut", nargs="*", default=[], help="parent:child, child instances removed from the parent's layout")
    parser.add_argument("--out", required=True, help="scope.json, scope.mk and floorplan/<unit>.mk are written here")
    parser.add_argument("--lef-dir", required=True, help="LEF views of the macros")
    parser.add_argument("--utilization", type=float, required=True, help="standard cell area over core area, in percent")
    parser.add_argument("--macro-halo", type=float, required=True, help="halo on each side of a macro, in um")
    parser.add_argument("--macro-channel", type=float, required=True, help="channel added to each macro and its halo, in um")
    parser.add_argument("--pin-pitch", type=float, required=True, help="distance of two pins on the core edge, in um")
    parser.add_argument("--pin-room", type=float, required=True, help="perimeter over the pins' own length")
    parser.add_argument("--port-buffer-area", type=float, required=True, help="area of the buffer the flow puts on each port bit, in um2")
    parser.add_argument("--core-margin", type=float, required=True, help="space from core to die edge, in um")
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
        missing = set(own[unit]["children"]) ^ set(units[unit]["children"])
        if missing:
            sys.exit(f"pnr_scope: {unit}: netlist and split disagree on the units below it: {' '.join(sorted(missing))}")

    totals = {}

    def total(unit, removed=()):
        """Cells, cell area and macros of each kind with every unit below, and the port bits of the layout,
        which gains the pins of every removed instance but its clock."""
        key = (unit, removed)
        if key not in totals:
            cells, area, kinds = own[unit]["cells"], own[unit]["area"], dict(own[unit]["kinds"])
            pins = own[unit]["port_bits"]
            for child, count in own[unit]["children"].items():
                if units[child]["definition"] in removed:
                    pins += count * (own[child]["port_bits"] - 1)
                    continue
                child_cells, child_area, child_kinds, _ = total(child)
                cells += count * child_cells
                area += count * child_area
                for kind, number in child_kinds.items():
                    kinds[kind] = kinds.get(kind, 0) + count * number
            totals[key] = (cells, area, kinds, pins)
        return totals[key]

    def below(unit, removed=()):
        result = []
        for child in sorted(own[unit]["children"]):
            if units[child]["definition"] not in removed:
                for name in [child] + below(child):
                    if name not in result:
                        result.append(name)
        return result

    # a unit of one macro and nothing else is no layout unit: its pins are placed, routed and timed
    # inside every unit that holds it, and alone it leaves hold repair no buffer budget
    def macro_only(unit):
        return own[unit]["cells"] == 0 and not own[unit]["children"] and sum(own[unit]["kinds"].values()) == 1

    sizes = {macro: macro_size(args.lef_dir, macro) for macro in macros}

    def floorplan(unit, removed=()):
        cells, area, kinds, pins = total(unit, removed)
        side = core_side(area, kinds, pins, sizes, args)
        macro_area = sum(count * sizes[kind][0] * sizes[kind][1] for kind, count in kinds.items())
        return dict(cells=cells, macros=sum(kinds.values()), cell_area=round(area, 1), macro_area=round(macro_area, 1),
                    pins=pins, core_side=round(side, 2), core_area=round(side * side, 1),
                    utilization=round(100 * (area + macro_area) / (side * side), 1))

    entries = []
    for unit, entry in units.items():
        plan = floorplan(unit)
        cells = plan["cells"]
        entries.append(
            dict(unit=unit, definition=entry["definition"], **plan,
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
            removed = sorted(name for name in own[unit]["children"] if units[name]["definition"] == child)
            if not removed:
                sys.exit(f"pnr_scope: {unit} has no instance of {child}")
            entry = next(item for item in entries if item["unit"] == unit)
            if entry["scope"]:
                continue
            full_cells = entry["cells"]
            entry.update(floorplan(unit, (child,)), scope=True, removed=removed, below=below(unit, (child,)),
                         full_cells=full_cells)

    # the units in scope that lay out each macro-only unit
    for entry in entries:
        if entry["macro_only"]:
            entry["held_by"] = sorted(item["unit"] for item in entries if item["scope"] and entry["unit"] in item["below"])

    # largest first, so that no long run is left at the tail
    entries.sort(key=lambda item: (-item["cells"], item["unit"]))
    with open(os.path.join(args.out, "scope.json.tmp"), "w") as handle:
        json.dump(dict(max_cells=args.max_cells, utilization=args.utilization, macro_halo=args.macro_halo,
                       macro_channel=args.macro_channel, pin_pitch=args.pin_pitch, pin_room=args.pin_room,
                       port_buffer_area=args.port_buffer_area,
                       units=entries), handle, indent=1)
        handle.write("\n")
    lines = ["PNR_SCOPE := " + " ".join(item["unit"] for item in entries if item["scope"])]
    for item in entries:
        if item["scope"]:
            lines.append(f"PNR_REMOVE_{item['unit']} := {' '.join(item['removed'])}")
    with open(os.path.join(args.out, "scope.mk.tmp"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # die and core of each unit in scope, read by pnr_config.mk
    os.makedirs(os.path.join(args.out, "floorplan"), exist_ok=True)
    names = ["scope.json", "scope.mk"]
    for item in entries:
        if item["scope"]:
            low, high = args.core_margin, args.core_margin + item["core_side"]
            name = os.path.join("floorplan", item["unit"] + ".mk")
            with open(os.path.join(args.out, name + ".tmp"), "w") as handle:
                handle.write(f"export CORE_AREA = {low:g} {low:g} {high:.2f} {high:.2f}\n")
                handle.write(f"export DIE_AREA = 0 0 {high + low:.2f} {high + low:.2f}\n")
            names.append(name)

    # replaced only when changed, so that make does not start over
    for name in names:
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
