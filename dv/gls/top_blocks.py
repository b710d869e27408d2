#!/usr/bin/env python3
"""Unit netlists renamed for Verilator, and the blocks that dv/gls/blocks.mk verilates one by one."""

import argparse
import json
import re
from pathlib import Path

UNIT_NAME = re.compile(r"\b(crb_[a-z0-9_]+)__([0-9a-f]{10})\b")
CELL = re.compile(r"^\s+\w+_ASAP7_75t_R\s", re.M)


# Verilator's library flow mangles a double underscore in a module name and then misses the module
def rename(text):
    return UNIT_NAME.sub(r"\1_\2", text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", help="units.json of the split")
    parser.add_argument("--syn", required=True, help="synthesis folder")
    parser.add_argument("--out", required=True)
    parser.add_argument("--top", default="crb_dfe_top")
    parser.add_argument("--block-cells", type=int, required=True)
    args = parser.parse_args()

    units = {unit["unit"]: unit for unit in json.loads(Path(args.units).read_text())}
    netlists = Path(args.out) / "netlist"
    netlists.mkdir(parents=True, exist_ok=True)

    # renamed copies, one file per module for -y
    cells = {}
    for name in units:
        text = (Path(args.syn) / name / "netlist.v").read_text()
        (netlists / f"{rename(name)}.v").write_text(rename(text))
        cells[name] = len(CELL.findall(text))

    blocks = {name for name in units if cells[name] >= args.block_cells}

    def nearest_blocks(name):
        found = []
        for child in units[name]["children"]:
            if child in blocks:
                found.append(child)
            else:
                found += [block for block in nearest_blocks(child) if block not in found]
        return found

    def total(name):
        return cells[name] + sum(total(child) for child in units[name]["children"])

    # children before parents, the largest first so that the longest runs start early
    order = []

    def visit(name):
        for child in sorted(units[name]["children"], key=total, reverse=True):
            visit(child)
        if name in blocks and name not in order:
            order.append(name)

    visit(args.top)

    lines = [f"GLS_TOP_BLOCKS := {' '.join(rename(name) for name in order)}"]
    for name in order:
        lines.append(f"GLS_TOP_BELOW_{rename(name)} := {' '.join(rename(b) for b in nearest_blocks(name))}")
    (Path(args.out) / "blocks.dep").write_text("\n".join(lines) + "\n")

    top_blocks = [args.top] if args.top in blocks else nearest_blocks(args.top)
    wrappers = [Path(args.out).resolve() / "blocks" / rename(name) / f"{rename(name)}.sv" for name in top_blocks]
    (Path(args.out) / "top_wrappers.txt").write_text("".join(f"{path}\n" for path in wrappers))

    # a library before the libraries it calls, for a single pass of the linker
    libraries = [Path(args.out).resolve() / "blocks" / rename(name) / f"lib{rename(name)}.a" for name in reversed(order)]
    (Path(args.out) / "libraries.txt").write_text("".join(f"{path}\n" for path in libraries))

    print(f"{len(units)} units, {len(blocks)} blocks of {args.block_cells} cells or more, "
          f"{sum(cells.values())} cells in the unit netlists")


if __name__ == "__main__":
    main()
