#!/usr/bin/env python3
"""Merge the per-instance modules of read_slang --keep-hierarchy into unique modules and cut synthesis units.

read_slang keeps no parameter values on a module it has elaborated, so two instances count as the same
module with the same parameters when their text is identical once source locations are dropped,
generated names are renumbered and their children are merged the same way.
"""

import argparse
import hashlib
import io
import json
import os
import re
import sys
from collections import OrderedDict, defaultdict


class Module:
    def __init__(self, name, attributes):
        self.name = name
        self.attributes = attributes
        self.body = []
        self.blackbox = any(line.split()[1] == "\\blackbox" for line in attributes)

    @property
    def definition(self):
        return self.name[1:].split("$", 1)[0]

    def cells(self):
        for index, line in enumerate(self.body):
            if line.startswith("  cell "):
                _, cell_type, cell_name = line.split()
                yield index, cell_type, cell_name

    def ports(self):
        return [line for line in self.body if re.match(r"  wire .*\b(input|output|inout) \d+ ", line)]


def parse(path):
    modules = OrderedDict()
    pending = []
    current = None
    with open(path) as handle:
        for raw in handle:
            line = raw.rstrip("\n")
            if current is None:
                if line.startswith("attribute "):
                    pending.append(line)
                elif line.startswith("module "):
                    current = Module(line.split()[1], pending)
                    pending = []
                elif line.startswith(("autoidx", "#")) or not line.strip():
                    continue
                else:
                    sys.exit(f"hier_split: unexpected line outside a module: {line}")
            elif line == "end":
                modules[current.name] = current
                current = None
            else:
                current.body.append(line)
    if current is not None:
        sys.exit("hier_split: truncated RTLIL")
    return modules


def strip_src(lines):
    keep = []
    for line in lines:
        if line.strip().startswith("attribute \\src "):
            continue
        keep.append(line)
    return keep


AUTO_NAME = re.compile(r"(?<=[\s{\"])\$[^\s{}\[\]\"]+")


def normalize(lines):
    """Rename generated identifiers by order of appearance, because their numbers are global."""
    names = {}

    def substitute(match):
        token = match.group(0)
        if token not in names:
            names[token] = f"$auto{len(names)}"
        return names[token]

    declared = set()
    for line in lines:
        fields = line.split()
        if fields and fields[0] in ("wire", "cell", "memory") and fields[-1].startswith("$"):
            declared.add(fields[-1])
    result = []
    for line in lines:
        result.append(
            AUTO_NAME.sub(lambda match: substitute(match) if match.group(0) in declared else match.group(0), line)
        )
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rtlil")
    parser.add_argument("--top", required=True)
    parser.add_argument("--unit", action="append", default=[], help="definition that is always a unit")
    parser.add_argument("--out", required=True, help="folder for the unit list of this top")
    parser.add_argument("--units", required=True, help="folder for unit sources, shared between tops")
    args = parser.parse_args()

    modules = parse(args.rtlil)
    top = "\\" + args.top
    if top not in modules:
        sys.exit(f"hier_split: top {args.top} not in {args.rtlil}")

    # canonical names, children first
    canonical = {}
    digest = {}
    visiting = set()

    def resolve(name):
        if name in canonical:
            return canonical[name]
        module = modules.get(name)
        if module is None:
            sys.exit(f"hier_split: module {name} is referenced but not defined")
        if module.blackbox:
            canonical[name] = name
            return name
        if name in visiting:
            sys.exit(f"hier_split: recursive instance of {name}")
        visiting.add(name)
        text = strip_src(module.body)
        for index, cell_type, _ in module.cells():
            if cell_type.startswith("$"):
                continue
            child = resolve(cell_type)
            text[text.index(module.body[index])] = module.body[index].replace(cell_type, child, 1)
        key = hashlib.sha1("\n".join([module.definition] + normalize(text)).encode()).hexdigest()
        digest[name] = key
        canonical[name] = key
        visiting.discard(name)
        return key

    resolve(top)

    # one representative per digest, named after its definition and digest, so that tops can share units
    variants = defaultdict(set)
    representative = {}
    for name, key in digest.items():
        variants[modules[name].definition].add(key)
        representative.setdefault(key, name)
    unique_name = {}
    for definition, keys in variants.items():
        for key in sorted(keys):
            unique_name[key] = f"{definition}__{key[:10]}"
    unique_name[digest[top]] = args.top

    def rename(name):
        if modules[name].blackbox:
            return name[1:]
        return unique_name[canonical[name]]

    # reference and instance counts over the unique hierarchy
    children = {}
    for key, name in representative.items():
        children[key] = [
            (cell_name, canonical[cell_type])
            for _, cell_type, cell_name in modules[name].cells()
            if not cell_type.startswith("$")
        ]
    references = defaultdict(int)
    for key, kids in children.items():
        for _, child in kids:
            references[child] += 1
    instances = defaultdict(int)
    order = []

    def count(key, multiplicity):
        instances[key] += multiplicity
        if key in representative:
            for _, child in children[key]:
                count(child, multiplicity)

    count(digest[top], 1)

    # standard cells that the RTL instantiates are black boxes too, but no macros
    macros = sorted(
        name[1:] for name, module in modules.items() if module.blackbox and not name.endswith("_ASAP7_75t_R")
    )
    forced = set(args.unit)
    units = {digest[top]}
    for key, name in representative.items():
        if references[key] > 1 or modules[name].definition in forced:
            units.add(key)

    # each unit with the modules it absorbs and the units it instantiates
    def gather(key, inside, below):
        for _, child in children.get(key, []):
            if child in units:
                below.add(child)
            elif child in representative:
                if child not in inside:
                    inside.append(child)
                    gather(child, inside, below)

    plan = {}
    for key in units:
        inside, below = [], set()
        gather(key, inside, below)
        plan[key] = (inside, below)

    def bottom_up(key, seen):
        if key in seen:
            return
        seen.add(key)
        for child in sorted(plan[key][1], key=lambda k: unique_name[k]):
            bottom_up(child, seen)
        order.append(key)

    bottom_up(digest[top], set())

    def emit(handle, name, new_name, blackbox=False):
        module = modules[name]
        if blackbox:
            handle.write("attribute \\blackbox 1\n")
        handle.write(f"module \\{new_name}\n")
        lines = module.ports() if blackbox else strip_src(module.body)
        for line in lines:
            if line.startswith("  cell ") and not blackbox:
                _, cell_type, cell_name = line.split()
                if not cell_type.startswith("$"):
                    line = f"  cell \\{rename(cell_type)} {cell_name}"
            handle.write(line + "\n")
        handle.write("end\n")

    def below(key):
        result = set(plan[key][1])
        for child in plan[key][1]:
            result |= below(child)
        return result

    # A unit's name fixes the text of its module but not where the units below it are cut, so a unit is
    # rewritten when its list of modules and black boxes changed, and otherwise kept, because rewriting it
    # would only renumber generated names. The top keeps its plain name, so its text is compared in full.
    def outline(text):
        return [line for line in text.splitlines() if line.startswith(("module ", "attribute \\blackbox"))]

    def write_once(path, text, named_by_content=True):
        if os.path.exists(path):
            with open(path) as handle:
                old = handle.read()
            if old == text or (named_by_content and outline(old) == outline(text)):
                return
        with open(path + ".tmp", "w") as handle:
            handle.write(text)
        os.replace(path + ".tmp", path)

    os.makedirs(args.out, exist_ok=True)
    os.makedirs(args.units, exist_ok=True)
    manifest = []
    for key in order:
        unit = unique_name[key]
        inside, children_below = plan[key]
        handle = io.StringIO()
        for child in sorted(children_below, key=lambda k: unique_name[k]):
            emit(handle, representative[child], unique_name[child], blackbox=True)
        for child in inside:
            emit(handle, representative[child], unique_name[child])
        emit(handle, representative[key], unit)
        write_once(os.path.join(args.units, unit + ".rtlil"), handle.getvalue(), unit != args.top)
        manifest.append(
            OrderedDict(
                unit=unit,
                definition=modules[representative[key]].definition,
                instances=instances[key],
                references=references[key],
                absorbed=[unique_name[child] for child in inside],
                children=sorted(unique_name[child] for child in children_below),
                below=sorted(unique_name[child] for child in below(key)),
                macros=sorted(
                    {
                        cell_type[1:]
                        for member in [key] + inside
                        for _, cell_type, _ in modules[representative[member]].cells()
                        if cell_type[1:] in macros
                    }
                ),
            )
        )

    with open(os.path.join(args.out, "units.json"), "w") as handle:
        handle.write(json.dumps(manifest, indent=1) + "\n")

    timed = [entry["unit"] for entry in manifest if entry["definition"] in forced or entry["unit"] == args.top]
    lines = ["HIER_UNITS := " + " ".join(entry["unit"] for entry in manifest)]
    lines.append("HIER_TIMED := " + " ".join(timed))
    lines.append("HIER_MACROS := " + " ".join(macros))
    for entry in manifest:
        lines.append(f"HIER_BELOW_{entry['unit']} := {' '.join(entry['below'])}")
        lines.append(f"HIER_CHILDREN_{entry['unit']} := {' '.join(entry['children'])}")
    with open(os.path.join(args.out, "units.mk"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # every unique module is mapped in exactly one run
    mapped = defaultdict(int)
    for key, (inside, _) in plan.items():
        mapped[key] += 1
        for child in inside:
            mapped[child] += 1
    wrong = [unique_name[key] for key in representative if mapped[key] != 1]
    if wrong:
        sys.exit("hier_split: not mapped exactly once: " + " ".join(sorted(wrong)))

if __name__ == "__main__":
    main()
