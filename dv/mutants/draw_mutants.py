#!/usr/bin/env python3
"""Draw one-line RTL faults for mutation testing and append them to the mutant table.

Candidate lines are logic lines of the units' RTL outside assertion blocks that at
least one operator of the fixed list applies to. Control and datapath lines are drawn
separately with shuf from a seeded byte stream, so the draw is repeatable. Rows already
in the table are kept and their lines are not drawn again. Files named with --files get
at least one row each, in the class that keeps the split even, and within a file listed
in RANGES, or given line ranges with --ranges, only the named lines are drawn.
"""

import argparse
import hashlib
import pathlib
import random
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = "id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest"

# unit: (source globs, suite that must catch its faults)
UNITS = {
    "duc": (["rtl/duc/*.sv", "rtl/top/crb_timing.sv"], "tb-test"),
    "cfr": (["rtl/cfr/*.sv"], "cfr-unit"),
    "dpd": (["rtl/dpd/crb_dpd_*.sv"], "dpd-unit"),
    "band": (["rtl/dpd/crb_band_*.sv"], "band-unit"),
    "oc": (["rtl/oc/*.sv", "rtl/top/crb_dac_port.sv"], "oc-unit"),
    "ctrl": (["rtl/ctrl/*.sv"], "tb-test"),
    "top": (["rtl/top/crb_tx_chain.sv", "rtl/top/crb_dfe_top.sv"], "tb-test"),
    "accum": (["rtl/adapt/accum/*.sv"], "accum-unit"),
    "solver": (["rtl/adapt/solver/*.sv"], "solver-unit"),
    "capture": (["rtl/adapt/capture/crb_capture*.sv"], "tb-test"),
    "align": (["rtl/adapt/capture/crb_align*.sv"], "tb-test"),
    "seq": (["rtl/adapt/seq/crb_adapt*.sv", "rtl/adapt/seq/crb_regs*.sv", "rtl/adapt/seq/crb_seq*.sv"], "tb-test"),
    "synth": (["rtl/adapt/seq/crb_lut_synth*.sv"], "tb-test"),
    "stats": (["rtl/stats/*.sv"], "stats-test"),
}

# constant tables written by the generators in dv/scripts, not hand-written logic
GENERATED = {
    "rtl/adapt/capture/crb_align_interp_pkg.sv",
    "rtl/adapt/solver/crb_solver_table_pkg.sv",
    "rtl/dpd/crb_band_coef_pkg.sv",
    "rtl/duc/crb_duc_coef_pkg.sv",
    "rtl/oc/crb_oc_table_pkg.sv",
    "rtl/pkg/crb_rsqrt_seed_pkg.sv",
}

# line ranges drawn from when a file is named with --files
RANGES = {
    # swap decision, pending flag and bank of the actuator
    "rtl/dpd/crb_dpd_actuator.sv": [(163, 189)],
    # each branch's bank flip and branch-delay load at the swap, placed once per branch by the actuator
    "rtl/dpd/crb_dpd_branch.sv": [(61, 79)],
}

# fixed operator list: name, pattern, replacement (first match on the line only)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("add-to-sub", r"(?<=\S) \+ (?=\S)", " - "),
    ("sub-to-add", r"(?<=\S) - (?=\S)", " + "),
    ("gt-to-ge", r" > ", " >= "),
    ("ge-to-gt", r" >= ", " > "),
    ("lt-to-le", r" < ", " <= "),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("arith-to-logic-shift", r">>>", ">>"),
    ("xor-to-or", r"(?<![\^|])\^(?![\^|=])", "|"),
    ("invert-if", r"\bif \((.*)\) begin$", r"if (!(\1)) begin"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|bank|pending|flush|lock|armed|inflight|count|busy|free|alloc|drain"
    r"|\bsym|flip|\bdl\b|_dl|enable|\breq|ack|\berr|last|started|slot|ptr|level|full|empty"
    r"|swap|marker|done|write|read|sel|grant|taken|trip|burst|beat|resp|rst"
)

SKIP_START = re.compile(
    r"^\s*(//|logic\b|typedef\b|localparam\b|parameter\b|input\b|output\b|import\b|module\b"
    r"|endmodule|function\b|endfunction|for \(genvar|assert|cover|assume|else \$|\$error|\$fatal|`)"
)


# elaboration-time conditions and loop bounds give build errors, not faults
GENERATE_OR_LOOP = re.compile(r"begin\s*:\s*g_|^\s*for \(")


def candidate_lines(path):
    """Yield (line number, text) of mutable logic lines outside assertion blocks."""
    in_assertions = False
    depth = 0
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assertions = True
            depth = 1
            continue
        if in_assertions:
            if stripped.startswith("`if"):
                depth += 1
            elif stripped.startswith("`endif"):
                depth -= 1
                in_assertions = depth > 0
            continue
        if not stripped or SKIP_START.match(text) or GENERATE_OR_LOOP.search(text):
            continue
        if "//" in stripped:
            stripped = stripped.split("//", 1)[0].rstrip()
        yield number, text


def applicable(text):
    code = text.split("//", 1)[0]
    return [op for op in OPERATORS if re.search(op[1], code)]


def classify(unit, text):
    if unit == "ctrl":
        return "control"
    return "control" if CONTROL_WORDS.search(text) else "data"


def seeded_bytes(seed, size=1 << 16):
    out = bytearray()
    counter = 0
    while len(out) < size:
        out += hashlib.sha256(f"{seed}:{counter}".encode()).digest()
        counter += 1
    return bytes(out)


def shuf(items, count, seed, scratch):
    """Draw count items with shuf from a seeded random source."""
    if not items or count <= 0:
        return []
    source = scratch / f"random_{seed}.bin"
    source.write_bytes(seeded_bytes(seed))
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines()[1:]:
            if line.strip():
                rows.append(line.split("\t"))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30, help="rows to add, half control, half data")
    parser.add_argument("--seed", default="crabapple-mutants-1")
    parser.add_argument("--scratch", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--units", nargs="*", help="draw only from these units")
    parser.add_argument("--files", nargs="*", help="draw at least one line from each of these files")
    parser.add_argument("--ranges", nargs="*", default=[], metavar="FILE:FIRST-LAST",
                        help="line ranges of a file named with --files, in place of its RANGES entry")
    args = parser.parse_args()

    ranges = dict(RANGES)
    given = {}
    for item in args.ranges:
        name, _, span = item.rpartition(":")
        first, _, last = span.partition("-")
        given.setdefault(name, []).append((int(first), int(last or first)))
    ranges.update(given)

    scratch = pathlib.Path(args.scratch)
    scratch.mkdir(parents=True, exist_ok=True)

    existing = read_table()
    taken = {(row[3], row[4]) for row in existing}

    pools = {"control": [], "data": []}
    per_file = {}
    for unit, (globs, _) in UNITS.items():
        if args.units and unit not in args.units:
            continue
        for pattern in globs:
            for path in sorted(ROOT.glob(pattern)):
                relative = path.relative_to(ROOT).as_posix()
                if relative in GENERATED or (args.files and relative not in args.files):
                    continue
                for number, text in candidate_lines(path):
                    if (relative, str(number)) in taken or not applicable(text):
                        continue
                    if args.files and relative in ranges and not any(
                            first <= number <= last for first, last in ranges[relative]):
                        continue
                    entry = f"{unit}\t{relative}\t{number}"
                    pools[classify(unit, text)].append(entry)
                    per_file.setdefault(relative, []).append(entry)

    half = args.count // 2
    drawn = []
    if args.files:
        missing = [name for name in args.files if name not in per_file]
        if missing or len(args.files) > args.count:
            sys.exit(f"no candidate line in {' '.join(missing)}" if missing else "fewer rows than files")

        # one line per file from the class that is behind, then the rest from the pools
        for name in args.files:
            control = sum(entry in pools["control"] for entry in drawn)
            kinds = ["control", "data"] if 2 * control <= len(drawn) else ["data", "control"]
            for kind in kinds:
                lines = [entry for entry in per_file[name] if entry in pools[kind]]
                if lines:
                    drawn += shuf(lines, 1, f"{args.seed}:{pathlib.Path(name).stem}", scratch)
                    break
        control = sum(entry in pools["control"] for entry in drawn)
        rest = {kind: [entry for entry in pools[kind] if entry not in drawn] for kind in pools}
        data = len(drawn) - control
        drawn += shuf(rest["control"], half - control, args.seed + ":control", scratch)
        drawn += shuf(rest["data"], args.count - half - data, args.seed + ":data", scratch)
    else:
        drawn = shuf(pools["control"], half, args.seed + ":control", scratch)
        drawn += shuf(pools["data"], args.count - half, args.seed + ":data", scratch)

    picker = random.Random(args.seed)
    next_id = 1 + max((int(row[0][1:]) for row in existing), default=0)
    rows = list(existing)
    for entry in drawn:
        unit, relative, number = entry.split("\t")
        text = (ROOT / relative).read_text().splitlines()[int(number) - 1]
        name, pattern, replacement = picker.choice(applicable(text))
        code, sep, comment = text.partition("//")
        mutated = re.sub(pattern, replacement, code, count=1) + sep + comment
        rows.append([
            f"M{next_id:02d}", unit, classify(unit, text), relative, number, name,
            text.strip(), mutated.strip(), UNITS[unit][1],
        ])
        next_id += 1

    with TABLE.open("w") as table:
        table.write(HEADER + "\n")
        for row in rows:
            table.write("\t".join(row) + "\n")
    print(f"{len(drawn)} rows drawn, {len(rows)} in {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
