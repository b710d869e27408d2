#!/usr/bin/env python3
"""Unit-by-unit equivalence of two elaborations of the design with yosys."""

import argparse
import concurrent.futures
import hashlib
import re
import subprocess
import sys
from pathlib import Path

MODULE = re.compile(r'^module \\(\S+)$')
CELL = re.compile(r'^(\s*cell )\\(\S+)( .*)$')
UNPROVEN = re.compile(r'Unproven \$equiv \S+: \\(\S+?)_gold\b')


def read_units(hier):
    units = {}
    for line in (hier / 'hier' / 'crb_dfe_top' / 'units.mk').read_text().splitlines():
        if line.startswith('HIER_UNITS :='):
            units = {name: hier / 'units' / f'{name}.rtlil' for name in line.split(':=')[1].split()}
    if not units:
        sys.exit(f'no HIER_UNITS in {hier}')
    return units


def unit_cells(path, units):
    """Child units by instance, in the unit's own module or in a submodule that the unit absorbed."""
    cells = {}
    module = None
    for line in path.read_text().splitlines():
        found = MODULE.match(line)
        if found:
            module = found.group(1).split('__')[0]
            continue
        found = CELL.match(line)
        if found and found.group(2) in units:
            cells[f'{module}/{found.group(3).split()[0]}'] = found.group(2)
    return cells


def pair_units(old_units, new_units, top):
    pairs = {}
    todo = [(top, top)]
    while todo:
        old, new = todo.pop()
        if new in pairs:
            if pairs[new] != old:
                sys.exit(f'{new} pairs with both {pairs[new]} and {old}')
            continue
        pairs[new] = old
        old_cells = unit_cells(old_units[old], old_units)
        new_cells = unit_cells(new_units[new], new_units)
        if set(old_cells) != set(new_cells):
            sys.exit(f'{new}: child instances differ from {old}')
        todo += [(old_cells[name], new_cells[name]) for name in new_cells]
    return pairs


def gate_text(path, unit, pairs):
    """The new unit renamed gate, its own submodules suffixed, child units under their old names."""
    lines = path.read_text().splitlines()
    modules = [MODULE.match(line).group(1) for line in lines if MODULE.match(line)]
    rename = {name: f'{name}_gate' for name in modules if name not in pairs}
    rename[unit] = 'gate'
    rename.update({name: pairs[name] for name in modules if name in pairs and name != unit})
    out = []
    skip = False
    blackbox = False
    for line in lines:
        if line == 'attribute \\blackbox 1':
            blackbox = True
            continue
        found = MODULE.match(line)
        if found:
            # the old file declares the same black boxes
            skip = blackbox
            blackbox = False
            if not skip:
                out.append(f'module \\{rename[found.group(1)]}')
            continue
        if skip:
            skip = line != 'end'
            continue
        if blackbox:
            out.append('attribute \\blackbox 1')
            blackbox = False
        found = CELL.match(line)
        if found and found.group(2) in rename:
            line = f'{found.group(1)}\\{rename[found.group(2)]}{found.group(3)}'
        out.append(line)
    return '\n'.join(out) + '\n'


def prove(old_path, new_path, old, new, pairs, work, seq, renames, unmatched, inline, timeout):
    gate = work / f'{new}.gate.rtlil'
    log = work / f'{new}.log'
    # unit names carry the hash of their text, so a proof of the same pair stands; the top's name
    # does not, so its proof is kept under the hash of its text
    key = new if '__' in new else f'{new}.{hashlib.sha1(new_path.read_bytes()).hexdigest()[:10]}'
    done = work / f'{key}.{old}.proven'
    if done.exists():
        return True, done.read_text().strip() + ' (earlier run)', (work / f'{new}.blacklist').read_text().split()
    gate.write_text(gate_text(new_path, new, pairs))
    blacklist = work / f'{new}.blacklist'
    if not blacklist.exists():
        blacklist.write_text(''.join(f'{net}\n' for net in unmatched.get(new.split('__')[0], [])))
    mapped = ''.join(f'rename {a} {b}\n' for a, b in renames.get(new.split('__')[0], []))
    for attempt in range(4):
        script = work / f'{new}.ys'
        # a child unit listed to be inlined replaces its black box in both texts
        children = ''.join(f'read_rtlil {old_path.parent / (name + ".rtlil")}\n'
                           for name in sorted(set(pairs.values()))
                           if name.split('__')[0] in inline.get(new.split('__')[0], []))
        script.write_text(
            f'read_rtlil {old_path}\n'
            f'rename {old} gold\n'
            f'read_rtlil {gate}\n'
            + children +
            'proc; flatten gold gate; memory; opt_clean\n'
            + (f'cd gold\n{mapped}cd ..\n' if mapped else '') +
            f'equiv_make -blacklist {blacklist} gold gate equiv\n'
            'hierarchy -top equiv\n'
            f'equiv_simple -seq {seq}\n'
            'equiv_status\n'
            f'equiv_induct -seq {seq}\n'
            'equiv_status -assert\n')
        try:
            result = subprocess.run(['yosys', '-q', '-l', str(log), '-s', str(script)],
                                    stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return False, f'time-out after {timeout} s, see {log}', []
        text = log.read_text()
        if result.returncode == 0 and 'Equivalence successfully proven!' in text:
            status = [line.strip() for line in text.splitlines() if 'are proven and' in line]
            done.write_text((status[-1] if status else 'proven') + '\n')
            return True, done.read_text().strip(), blacklist.read_text().split()
        # an internal net whose bits are ordered differently in the two texts, or which differs
        # only where no port can see it, cannot be matched by name, so leave the nets that stayed
        # unproven out of the matching and prove the ports and registers without them
        left_out = set(blacklist.read_text().split())
        names = {m.group(1) for m in UNPROVEN.finditer(text)} - left_out
        if not names or names & port_names(old_path, old):
            break
        blacklist.write_text('\n'.join(sorted(left_out | names)) + '\n')
    return False, f'not proven, see {log}', []


def read_renames(path):
    renames = {}
    if path:
        for line in path.read_text().splitlines():
            fields = line.split('#')[0].split()
            if fields:
                renames.setdefault(fields[0], []).append((fields[1], fields[2]))
    return renames


def read_unmatched(path):
    unmatched, inline = {}, {}
    if path:
        for line in path.read_text().splitlines():
            fields = line.split('#')[0].split()
            if len(fields) == 3 and fields[1] == 'inline':
                inline.setdefault(fields[0], []).append(fields[2])
            elif fields:
                unmatched.setdefault(fields[0], []).append(fields[1])
    return unmatched, inline


def port_names(path, unit):
    ports = set()
    inside = False
    for line in path.read_text().splitlines():
        found = MODULE.match(line)
        if found:
            inside = found.group(1) == unit
            continue
        if inside and line.strip().startswith('wire ') and (' input ' in line or ' output ' in line):
            ports.add(line.split()[-1].lstrip('\\'))
    return ports


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--old', type=Path, required=True, help='hier build of the reference RTL')
    parser.add_argument('--new', type=Path, required=True, help='hier build of the RTL to check')
    parser.add_argument('--work', type=Path, required=True)
    parser.add_argument('--top', default='crb_dfe_top')
    parser.add_argument('--seq', type=int, default=4)
    parser.add_argument('--jobs', type=int, default=4)
    parser.add_argument('--timeout', type=int, default=7200, help='seconds per unit')
    parser.add_argument('--unmatched', type=Path, help='module, internal net left out of the matching')
    parser.add_argument('--renames', type=Path, help='module, register name in the old text, name in the new one')
    args = parser.parse_args()

    old_units = read_units(args.old)
    new_units = read_units(args.new)
    pairs = pair_units(old_units, new_units, args.top)
    renames = read_renames(args.renames)
    unmatched, inline = read_unmatched(args.unmatched)
    args.work.mkdir(parents=True, exist_ok=True)

    # the top's name carries no hash of its text, so the top is always proved
    changed = sorted(new for new in pairs if pairs[new] != new or '__' not in new)
    for new in sorted(set(pairs) - set(changed)):
        print(f'SAME   {new}', flush=True)
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runs = {pool.submit(prove, old_units[pairs[new]], new_units[new], pairs[new], new, pairs, args.work,
                            args.seq, renames, unmatched, inline, args.timeout): new for new in changed}
        for run in concurrent.futures.as_completed(runs):
            new = runs[run]
            proved, status, blacklist = run.result()
            failed += not proved
            note = f' (nets left unmatched: {" ".join(blacklist)})' if blacklist else ''
            print(f'{"PROVEN" if proved else "FAIL  "} {new} against {pairs[new]}: {status}{note}', flush=True)
    print(f'{len(pairs)} units, {len(pairs) - len(changed)} unchanged, {len(changed) - failed} proven, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
