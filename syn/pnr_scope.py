#!/usr/bin/env python3
"""Standard cells of every unit with the units below it, from the synthesis statistics, the layout runs of make pnr
with the units each covers, and the core area of each run."""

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


def signal_pins(lef_dir, macro):
    with open(os.path.join(lef_dir, macro + ".lef")) as handle:
        text = handle.read()
    pins = re.findall(r"^\s*PIN\s+\S+\s*$(.*?)^\s*END\s", text, re.M | re.S)
    if not pins:
        raise ValueError(f"{lef_dir}: no pins for {macro}")
    return sum(1 for body in pins if not re.search(r"USE\s+(POWER|GROUND)\s*;", body))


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
    """Side of the square core: cells and port buffers at the target utilization beside the macros and child blocks
    with their halos and channel, at least the packed macros and blocks, and at least the perimeter that the pins
    need."""
    margin = 2 * args.macro_halo + args.macro_channel
    blocks = [(sizes[kind][0] + margin, sizes[kind][1] + margin) for kind, count in kinds.items() for _ in range(count)]
    need = (area + pins * args.port_buffer_area) / (args.utilization / 100) + sum(width * height for width, height in blocks)
    side = math.sqrt(need)
    side = max(side, pins * args.pin_pitch * args.pin_room / 4)
    while blocks and not shelves_fit(side, blocks):
        side += 1.0
    return side


def write_if_changed(path, text):
    """Replaced only when changed, so that make does not start over."""
    if os.path.exists(path):
        with open(path) as handle:
            if handle.read() == text:
                return
    with open(path + ".tmp", "w") as handle:
        handle.write(text)
    os.replace(path + ".tmp", path)


def floorplan_text(side, margin):
    low, high = margin, margin + side
    return (f"export CORE_AREA = {low:g} {low:g} {high:.2f} {high:.2f}\n"
            f"export DIE_AREA = 0 0 {high + low:.2f} {high + low:.2f}\n")


def plan(args):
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

    def total(unit):
        """Cells, cell area and macros of each kind with every unit below."""
        if unit not in totals:
            cells, area, kinds = own[unit]["cells"], own[unit]["area"], dict(own[unit]["kinds"])
            for child, count in own[unit]["children"].items():
                child_cells, child_area, child_kinds = total(child)
                cells += count * child_cells
                area += count * child_area
                for kind, number in child_kinds.items():
                    kinds[kind] = kinds.get(kind, 0) + count * number
            totals[unit] = (cells, area, kinds)
        return totals[unit]

    def below(unit):
        result = []
        for child in sorted(own[unit]["children"]):
            for name in [child] + below(child):
                if name not in result:
                    result.append(name)
        return result

    # A memory wrapper (macros and no unit below) is linked into the netlist of a parent laid out unit by unit,
    # because the flip-flop to macro paths need both ends in one layout for hold repair.
    def wrapper(unit):
        return bool(own[unit]["kinds"]) and not own[unit]["children"]

    roots = [unit for unit in units if not any(unit in entry["children"] for entry in units.values())]
    if len(roots) != 1:
        sys.exit(f"pnr_scope: expected one top unit, found {' '.join(sorted(roots)) or 'none'}")

    sizes = {macro: macro_size(args.lef_dir, macro) for macro in macros}
    runs = {}

    def add_run(unit):
        if unit in runs:
            return runs[unit]
        cells, area, kinds = total(unit)
        entry = dict(unit=unit, definition=units[unit]["definition"], total_cells=cells, pins=own[unit]["port_bits"])
        if cells <= args.whole_cells:
            entry.update(mode="whole", linked=below(unit), blocks={}, height=0, cells=cells, area=round(area, 3),
                         kinds=kinds)
        else:
            linked = sorted(child for child in own[unit]["children"] if wrapper(child))
            blocks = {child: count for child, count in sorted(own[unit]["children"].items()) if child not in linked}
            cells, area, kinds = own[unit]["cells"], own[unit]["area"], dict(own[unit]["kinds"])
            for child in linked:
                count = own[unit]["children"][child]
                child_cells, child_area, child_kinds = total(child)
                cells += count * child_cells
                area += count * child_area
                for kind, number in child_kinds.items():
                    kinds[kind] = kinds.get(kind, 0) + count * number
            height = 1 + max((add_run(child)["height"] for child in blocks), default=-1)
            entry.update(mode="blocks", linked=linked, blocks=blocks, height=height, cells=cells, area=round(area, 3),
                         kinds=kinds)
        if entry["height"] >= len(args.layers):
            sys.exit(f"pnr_scope: {unit} is {entry['height']} levels above its whole units, more than the layers "
                     f"{' '.join(args.layers)} allow")
        entry["layer"] = args.layers[entry["height"]]
        entry["covers"] = [unit] + entry["linked"]
        entry["macros"] = sum(kinds.values())
        if entry["mode"] == "whole":
            side = core_side(area, kinds, entry["pins"], sizes, args)
            macro_area = sum(count * sizes[kind][0] * sizes[kind][1] for kind, count in kinds.items())
            entry.update(core_side=round(side, 2), core_area=round(side * side, 1),
                         utilization=round(100 * (area + macro_area) / (side * side), 1))
        runs[unit] = entry
        return entry

    add_run(roots[0])
    covered = {name for entry in runs.values() for name in entry["covers"]}
    abstracts = sorted({block for entry in runs.values() for block in entry["blocks"]})
    order = sorted(runs.values(), key=lambda item: (-item["total_cells"], item["unit"]))
    rule = {key: getattr(args, key) for key in
            ("whole_cells", "layers", "utilization", "macro_halo", "macro_channel", "pin_pitch", "pin_room",
             "port_buffer_area", "core_margin")}
    scope = dict(rule, macro_sizes=sizes, runs=order,
                 units=[dict(unit=unit, definition=units[unit]["definition"], total_cells=total(unit)[0],
                             covered=unit in covered, run=unit in runs)
                        for unit in sorted(units, key=lambda name: (-total(name)[0], name))])
    os.makedirs(os.path.join(args.out, "runs"), exist_ok=True)
    write_if_changed(os.path.join(args.out, "scope.json"), json.dumps(scope, indent=1) + "\n")

    lines = ["PNR_RUNS := " + " ".join(item["unit"] for item in order),
             "PNR_ABSTRACTS := " + " ".join(abstracts)]
    for item in order:
        lines.append(f"PNR_MODE_{item['unit']} := {item['mode']}")
        lines.append(f"PNR_LINKED_{item['unit']} := {' '.join(item['linked'])}")
        lines.append(f"PNR_BLOCKS_{item['unit']} := {' '.join(item['blocks'])}")
    write_if_changed(os.path.join(args.out, "scope.mk"), "\n".join(lines) + "\n")

    # settings of each run, read by pnr_config.mk
    for item in order:
        text = f"export MAX_ROUTING_LAYER = {item['layer']}\nexport PNR_BLOCKS = {' '.join(item['blocks'])}\n"
        if item["mode"] == "whole":
            text += floorplan_text(item["core_side"], args.core_margin)
        else:
            text += "include $(PNR_LAYOUTS)/$(DESIGN_NAME)/floorplan.mk\n"
        write_if_changed(os.path.join(args.out, "runs", item["unit"] + ".mk"), text)


def parent_floorplan(args):
    """Core of a run with child blocks, from the abstracts that the blocks' own runs wrote."""
    with open(args.scope) as handle:
        scope = json.load(handle)
    entry = next((item for item in scope["runs"] if item["unit"] == args.parent), None)
    if entry is None or entry["mode"] != "blocks":
        sys.exit(f"pnr_scope: {args.parent} is no run with child blocks")
    rule = argparse.Namespace(**{key: scope[key] for key in
                                 ("utilization", "macro_halo", "macro_channel", "pin_pitch", "pin_room",
                                  "port_buffer_area", "core_margin")})
    sizes = {kind: tuple(size) for kind, size in scope["macro_sizes"].items()}
    kinds = dict(entry["kinds"])
    pins = {}
    for block, count in entry["blocks"].items():
        folder = os.path.join(args.layouts, block, "results/asap7", block, "base")
        sizes[block] = macro_size(folder, block)
        pins[block] = signal_pins(folder, block)
        kinds[block] = count

    # The parent routes over a block on its top layer alone, in one direction, so the wires to a block's pins
    # leave through the gaps between blocks. The halo gives each gap one pin pitch per pin of a block side.
    rule.macro_halo = max([rule.macro_halo] + [count / 8 * rule.pin_pitch for count in pins.values()])
    side = core_side(entry["area"], kinds, entry["pins"], sizes, rule)
    block_area = sum(count * sizes[kind][0] * sizes[kind][1] for kind, count in kinds.items())
    plan = dict(unit=args.parent, cells=entry["cells"], macros=entry["macros"], blocks=entry["blocks"],
                block_sizes={block: sizes[block] for block in entry["blocks"]}, block_pins=pins,
                macro_halo=round(rule.macro_halo, 2), cell_area=entry["area"],
                pins=entry["pins"], core_side=round(side, 2), core_area=round(side * side, 1),
                utilization=round(100 * (entry["area"] + block_area) / (side * side), 1))
    out = os.path.join(args.layouts, args.parent)
    with open(os.path.join(out, "floorplan.json"), "w") as handle:
        json.dump(plan, handle, indent=1)
        handle.write("\n")
    with open(os.path.join(out, "floorplan.mk"), "w") as handle:
        handle.write(floorplan_text(side, rule.core_margin))
        handle.write(f"export MACRO_PLACE_HALO = {rule.macro_halo:.2f} {rule.macro_halo:.2f}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--parent", help="write the floorplan of this run from its blocks' abstracts")
    parser.add_argument("--scope", help="scope.json, with --parent")
    parser.add_argument("--layouts", help="folder of the layout runs, with --parent")
    parser.add_argument("--hier")
    parser.add_argument("--build")
    parser.add_argument("--whole-cells", type=int, help="largest unit laid out whole, in cells with the units below")
    parser.add_argument("--layers", nargs="+", help="top routing layer of a run by its height above the whole runs")
    parser.add_argument("--out", help="scope.json, scope.mk and runs/<unit>.mk are written here")
    parser.add_argument("--lef-dir", help="LEF views of the macros")
    parser.add_argument("--utilization", type=float, help="standard cell area over core area, in percent")
    parser.add_argument("--macro-halo", type=float, help="halo on each side of a macro or block, in um")
    parser.add_argument("--macro-channel", type=float, help="channel added to each macro or block and its halo, in um")
    parser.add_argument("--pin-pitch", type=float, help="distance of two pins on the core edge, in um")
    parser.add_argument("--pin-room", type=float, help="perimeter over the pins' own length")
    parser.add_argument("--port-buffer-area", type=float, help="area of the buffer the flow puts on each port bit, in um2")
    parser.add_argument("--core-margin", type=float, help="space from core to die edge, in um")
    args = parser.parse_args()
    if args.parent:
        if not args.scope or not args.layouts:
            parser.error("--parent needs --scope and --layouts")
        parent_floorplan(args)
        return
    needed = ["hier", "build", "whole_cells", "layers", "out", "lef_dir", "utilization", "macro_halo", "macro_channel",
              "pin_pitch", "pin_room", "port_buffer_area", "core_margin"]
    absent = [name for name in needed if getattr(args, name) is None]
    if absent:
        parser.error("missing " + " ".join("--" + name.replace("_", "-") for name in absent))
    plan(args)


if __name__ == "__main__":
    main()
