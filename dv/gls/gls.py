#!/usr/bin/env python3
import argparse
import concurrent.futures
import json
import os
import re
import subprocess
import sys
import time

PLATFORM_CELLS = "platforms/asap7/verilog/stdcell"
RESET = "i_rst_n"
CLOCK = "i_clk"
TIME_LIMIT = 3600


def known_issues(path, suite):
    issues = {}
    if not os.path.exists(path):
        return issues
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split("|", 2)
            if len(fields) == 3 and fields[0] == "test" and fields[1].startswith(suite + ":"):
                issues[fields[1][len(suite) + 1:]] = fields[2]
    return issues


def find_unit(units_json, module):
    with open(units_json, encoding="utf-8") as handle:
        units = json.load(handle)
    matches = [unit for unit in units if unit["definition"] == module]
    if len(matches) != 1:
        raise RuntimeError(f"{module}: {len(matches)} units in {units_json}, expected exactly one")
    unit = matches[0]
    if unit["macros"]:
        raise RuntimeError(f"{module}: holds macros {unit['macros']}, which have no simulation model here")
    return unit["unit"], unit["below"]


def netlist_ports(path, unit):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    header = re.search(r"module\s+" + re.escape(unit) + r"\s*\(([^;]*)\);", text)
    if not header:
        raise RuntimeError(f"{path}: no module {unit}")
    order = [name.strip() for name in header.group(1).split(",") if name.strip()]
    body = text[header.end():text.index("endmodule", header.end())]
    declared = {}
    for match in re.finditer(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", body, re.M):
        direction, msb, lsb, name = match.groups()
        if msb is not None and int(lsb) != 0:
            raise RuntimeError(f"{path}: port {name} does not end at bit 0")
        declared[name] = (direction, int(msb) + 1 if msb is not None else 1)
    missing = [name for name in order if name not in declared]
    if missing:
        raise RuntimeError(f"{path}: ports without a declaration: {missing}")
    return [(name, *declared[name]) for name in order]


def rtl_ports(module, file_list, work):
    out = os.path.join(work, "ports.json")
    subprocess.run(["slang", "--top", module, "-F", file_list, "-q", "--ast-json", out,
                    "--ast-json-scope", module], check=True)
    with open(out, encoding="utf-8") as handle:
        tree = json.load(handle)
    ports = {}
    for member in tree["body"]["members"]:
        if member.get("kind") == "Port":
            type_name = member["type"].split(" ")[-1]
            base, _, dims = type_name.partition("$")
            ports[member["name"]] = (base, dims)
    return ports


def rtl_testbench(module, ports, types, clocks):
    lines = ["module crb_gls_rtl_tb;", ""]
    lines.append(f"  localparam int CLOCKS = {clocks};")
    lines.append("")
    lines.append(f"  logic {CLOCK};")
    for name, _, width in ports:
        if name == CLOCK:
            continue
        base, dims = types[name]
        if name == RESET:
            lines.append(f"  {base} {name} = 1'b0;")
        else:
            lines.append(f"  {base} {name} {dims};" if dims else f"  {base} {name};")
        lines.append(f"  logic [{width - 1}:0] flat_{name};")
    lines.append("  int file;")
    lines.append("  int clock = 0;")
    lines.append("")

    # bit order of the netlist ports: left element of an unpacked array at the top
    lines.append("  // netlist port order")
    for name, _, width in ports:
        if name == CLOCK:
            continue
        lines.append(f"  assign flat_{name} = {{>>{{{name}}}}};")
    lines.append("")
    lines.append("  initial begin")
    for name, _, width in ports:
        if name != CLOCK:
            lines.append(f"    if ($bits({name}) != {width}) $fatal(1, \"{name} is not {width} bits wide\");")
    lines.append("  end")
    lines.append("")

    # reset at the start and in mid-run
    lines.append(f"  always @(posedge {CLOCK}) begin")
    lines.append("    clock <= clock + 1;")
    lines.append(f"    {RESET} <= !(clock < 3 || (clock >= CLOCKS / 2 && clock < CLOCKS / 2 + 3));")
    lines.append("  end")
    lines.append("")

    connections = [f"      .{name}({name})" for name, _, _ in ports]
    lines.append(f"  {module} u_dut (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")
    lines.append(f"  crb_gls_{module[4:]}_stim #(")
    lines.append("      .CLOCKS(CLOCKS)")
    lines.append("  ) u_stim (.*);")
    lines.append("")
    lines.append("  initial begin")
    lines.append(f"    {CLOCK} = 1'b0;")
    lines.append(f"    forever #5 {CLOCK} = ~{CLOCK};")
    lines.append("  end")
    lines.append("")
    names = [name for name, _, _ in ports if name != CLOCK]
    fields = " ".join(["%0d"] + ["%h"] * len(names))
    values = ", ".join(["clock"] + [f"flat_{name}" for name in names])
    lines.append("  // every clock, after the outputs settle")
    lines.append("  initial begin")
    lines.append("    string path;")
    lines.append("    if (!$value$plusargs(\"vectors=%s\", path)) $fatal(1, \"no +vectors= file\");")
    lines.append("    file = $fopen(path, \"w\");")
    lines.append("    if (file == 0) $fatal(1, \"cannot write %s\", path);")
    lines.append("  end")
    lines.append("")
    lines.append(f"  always @(negedge {CLOCK}) begin")
    lines.append(f"    $fwrite(file, \"{fields}\\n\", {values});")
    lines.append("    if (clock == CLOCKS) begin")
    lines.append("      $fclose(file);")
    lines.append("      $finish;")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def gate_testbench(unit, ports):
    inputs = [(name, width) for name, direction, width in ports if direction == "input" and name != CLOCK]
    outputs = [(name, width) for name, direction, width in ports if direction == "output"]
    lines = ["`timescale 1ns / 1ps", "", "module crb_gls_gate_tb;", ""]
    lines.append(f"  reg {CLOCK};")
    for name, width in inputs:
        lines.append(f"  reg [{width - 1}:0] {name};")
        lines.append(f"  reg [{width - 1}:0] next_{name};")
    for name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
        lines.append(f"  reg [{width - 1}:0] expect_{name};")
    lines.append("  localparam SHOWN = 5;")
    lines.append("  integer file, status, clock, started, compared, bits, mismatches, unknown, wrong, b;")
    lines.append("  integer shown_wrong, shown_unknown, last;")
    lines.append("  reg [1023:0] path;")
    lines.append("")
    connections = [f"      .{name}({name})" for name, _, _ in ports]
    lines.append(f"  {unit} u_dut (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")
    lines.append("  initial begin")
    lines.append(f"    {CLOCK} = 1'b0;")
    lines.append(f"    forever #5 {CLOCK} = ~{CLOCK};")
    lines.append("  end")
    lines.append("")
    fields = " ".join(["%d"] + ["%h"] * (len(inputs) + len(outputs)))
    targets = ", ".join(["clock"] + [f"next_{name}" if direction == "input" else f"expect_{name}"
                                     for name, direction, _ in ports if name != CLOCK])
    count = 1 + len(inputs) + len(outputs)
    lines.append("  initial begin")
    lines.append("    if (!$value$plusargs(\"vectors=%s\", path)) $fatal(1, \"no +vectors= file\");")
    lines.append("    file = $fopen(path, \"r\");")
    lines.append("    if (file == 0) $fatal(1, \"cannot read %0s\", path);")
    lines.append("    started = 0;")
    lines.append("    compared = 0;")
    lines.append("    bits = 0;")
    lines.append("    mismatches = 0;")
    lines.append("    unknown = 0;")
    lines.append("    shown_wrong = 0;")
    lines.append("    last = 0;")
    lines.append("    shown_unknown = 0;")
    lines.append(f"    status = $fscanf(file, \"{fields}\\n\", {targets});")
    lines.append(f"    while (status == {count}) begin")
    lines.append(f"      @(posedge {CLOCK});")
    lines.append("      #1;")
    for name, _ in inputs:
        lines.append(f"      {name} = next_{name};")
    lines.append(f"      @(negedge {CLOCK});")
    lines.append(f"      if (started == 0 && {RESET} === 1'b0) started = 1;")
    lines.append(f"      if (started == 1 && {RESET} === 1'b1) started = 2;")
    lines.append("      if (started == 2) begin")
    lines.append("        compared = compared + 1;")
    for name, width in outputs:
        lines.append(f"        bits = bits + {width};")
        lines.append(f"        if ({name} !== expect_{name}) begin")
        lines.append("          wrong = 0;")
        lines.append(f"          for (b = 0; b < {width}; b = b + 1) begin")
        lines.append(f"            if ({name}[b] === 1'bx || {name}[b] === 1'bz) unknown = unknown + 1;")
        lines.append(f"            else if ({name}[b] !== expect_{name}[b]) wrong = wrong + 1;")
        lines.append("          end")
        lines.append("          mismatches = mismatches + wrong;")
        lines.append("          last = clock;")
        lines.append("          if (wrong > 0 && shown_wrong < SHOWN) begin")
        lines.append(f"            $display(\"MISMATCH clock %0d {name} expected %h seen %h\",")
        lines.append(f"                     clock, expect_{name}, {name});")
        lines.append("            shown_wrong = shown_wrong + 1;")
        lines.append("          end else if (wrong == 0 && shown_unknown < SHOWN) begin")
        lines.append(f"            $display(\"X clock %0d {name} expected %h seen %h\",")
        lines.append(f"                     clock, expect_{name}, {name});")
        lines.append("            shown_unknown = shown_unknown + 1;")
        lines.append("          end")
        lines.append("        end")
    lines.append("      end")
    lines.append(f"      status = $fscanf(file, \"{fields}\\n\", {targets});")
    lines.append("    end")
    lines.append("    if (status != -1) $display(\"ERROR unparsed vector after clock %0d\", clock);")
    lines.append("    $display(\"GLS clocks %0d output_bits %0d mismatches %0d unknown %0d last %0d\",")
    lines.append("             compared, bits, mismatches, unknown, last);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def toggled_bits(vectors, ports):
    names = [(name, direction, width) for name, direction, width in ports if name != CLOCK]
    reset = [name for name, _, _ in names].index(RESET)
    first = {}
    changed = {}
    started = 0
    with open(vectors, encoding="utf-8") as handle:
        for line in handle:
            fields = line.split()[1:]
            if started == 0 and fields[reset] == "0":
                started = 1
            elif started == 1 and fields[reset] == "1":
                started = 2
            if started < 2:
                continue
            for (name, direction, _), field in zip(names, fields):
                if direction == "output":
                    value = int(field, 16)
                    first.setdefault(name, value)
                    changed[name] = changed.get(name, 0) | (value ^ first[name])
    total = sum(width for _, direction, width in names if direction == "output")
    return sum(bin(value).count("1") for value in changed.values()), total


def run(command, log, cwd=None):
    started = time.monotonic()
    with open(log, "w", encoding="utf-8") as handle:
        try:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd,
                                    timeout=TIME_LIMIT, check=False)
            status = result.returncode
        except subprocess.TimeoutExpired:
            status = "time-out"
    return status, time.monotonic() - started


def simulate(module, args):
    work = os.path.join(args.work, module)
    os.makedirs(work, exist_ok=True)
    unit, below = find_unit(os.path.join(args.syn, "hier", args.top, "units.json"), module)
    netlists = [os.path.join(args.syn, name, "netlist.v") for name in [unit] + below]
    for path in netlists:
        if not os.path.exists(path):
            raise RuntimeError(f"missing netlist {path}")
    ports = netlist_ports(netlists[0], unit)
    names = [name for name, _, _ in ports]
    if CLOCK not in names or RESET not in names:
        raise RuntimeError(f"{unit}: no {CLOCK} or {RESET} port")
    types = rtl_ports(module, args.file_list, work)
    if set(types) != set(names):
        raise RuntimeError(f"{module}: RTL ports {sorted(set(types) ^ set(names))} differ from the netlist")
    stim = os.path.join(args.stim_dir, f"crb_gls_{module[4:]}_stim.sv")
    clocks = args.unit_clocks.get(module, args.clocks)

    with open(os.path.join(work, "crb_gls_rtl_tb.sv"), "w", encoding="utf-8") as handle:
        handle.write(rtl_testbench(module, ports, types, clocks))
    with open(os.path.join(work, "crb_gls_gate_tb.v"), "w", encoding="utf-8") as handle:
        handle.write(gate_testbench(unit, ports))

    # RTL with its assertions, every register starting at a random value
    vectors = os.path.join(work, "vectors.txt")
    rtl_dir = os.path.join(work, "rtl")
    status, rtl_build = run(["verilator", "--binary", "--timing", "--assert", "--x-initial", "unique",
                             "--x-assign", "unique", "--timescale", "1ns/1ps", "-Wno-fatal", "-j", str(args.jobs),
                             "--top-module", "crb_gls_rtl_tb", "--Mdir", rtl_dir, "-o", "rtl_tb",
                             "-F", args.file_list, stim, os.path.join(work, "crb_gls_rtl_tb.sv")],
                            os.path.join(work, "rtl_build.log"))
    if status != 0:
        return unit, f"RTL build failed ({status}), see {work}/rtl_build.log", None
    status, rtl_time = run([os.path.join(rtl_dir, "rtl_tb"), f"+vectors={vectors}", "+verilator+rand+reset+2",
                            f"+verilator+seed+{args.seed}"], os.path.join(work, "rtl_sim.log"))
    with open(os.path.join(work, "rtl_sim.log"), encoding="utf-8") as handle:
        rtl_log = handle.read()
    if status != 0 or "%Error" in rtl_log or "Assertion failed" in rtl_log:
        return unit, f"RTL simulation failed ({status}), see {work}/rtl_sim.log", None

    # netlist from X on the recorded inputs
    cells = os.path.join(args.flow_home, PLATFORM_CELLS)
    if not args.flow_home or not os.path.isdir(cells):
        raise RuntimeError(f"no ASAP7 cell models in {cells}, FLOW_HOME is not set")
    models = sorted(os.path.join(cells, name) for name in os.listdir(cells) if "RVT" in name and name.endswith(".v"))
    models.append(os.path.join(cells, "empty.v"))
    status, gate_build = run([args.iverilog, "-g2012", "-o", os.path.join(work, "gate_tb.vvp"), "-s", "crb_gls_gate_tb"]
                             + models + netlists + [os.path.join(work, "crb_gls_gate_tb.v")],
                             os.path.join(work, "gate_build.log"))
    if status != 0:
        return unit, f"netlist build failed ({status}), see {work}/gate_build.log", None
    status, gate_time = run([args.vvp, "-n", os.path.join(work, "gate_tb.vvp"), f"+vectors={vectors}"],
                            os.path.join(work, "gate_sim.log"))
    with open(os.path.join(work, "gate_sim.log"), encoding="utf-8") as handle:
        gate_log = handle.read()
    summary = re.search(r"^GLS clocks (\d+) output_bits (\d+) mismatches (\d+) unknown (\d+) last (\d+)$",
                        gate_log, re.M)
    if status != 0 or not summary or "ERROR" in gate_log:
        return unit, f"netlist simulation failed ({status}), see {work}/gate_sim.log", None
    figures = {
        "clocks": int(summary.group(1)),
        "bits": int(summary.group(2)),
        "mismatches": int(summary.group(3)),
        "unknown": int(summary.group(4)),
        "last": int(summary.group(5)),
        "diffs": [line for line in gate_log.splitlines() if line.startswith(("MISMATCH", "X "))],
        "times": (rtl_build, rtl_time, gate_build, gate_time),
        "toggled": toggled_bits(vectors, ports),
    }
    return unit, None, figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("modules", nargs="+")
    parser.add_argument("--syn", required=True)
    parser.add_argument("--top", default="crb_dfe_top")
    parser.add_argument("--work", required=True)
    parser.add_argument("--file-list", default="rtl/crb_dfe.f")
    parser.add_argument("--stim-dir", default=os.path.dirname(os.path.abspath(__file__)))
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", ""))
    parser.add_argument("--clocks", type=int, default=20000)
    parser.add_argument("--unit-clocks", nargs="*", default=[], metavar="MODULE=CLOCKS")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2, help="compile jobs of one RTL build")
    parser.add_argument("--units", type=int, default=2, help="units simulated at a time")
    parser.add_argument("--iverilog", default="iverilog")
    parser.add_argument("--vvp", default="vvp")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--result-file", default=os.environ.get("RESULT_FILE", ""))
    args = parser.parse_args()
    args.unit_clocks = {name: int(count) for name, count in (item.split("=") for item in args.unit_clocks)}
    args.work = os.path.abspath(args.work)
    args.syn = os.path.abspath(args.syn)
    args.file_list = os.path.abspath(args.file_list)

    issues = known_issues(args.known, "gls")
    version = subprocess.run([args.iverilog, "-V"], capture_output=True, text=True, check=False).stdout
    match = re.search(r"Icarus Verilog version (\d+)", version)
    if not match or int(match.group(1)) < 13:
        print(f"FAIL {args.iverilog} is not Icarus Verilog 13 or later: {version.splitlines()[:1]}")
        return 1

    def attempt(module):
        try:
            return simulate(module, args)
        except (RuntimeError, OSError, subprocess.CalledProcessError, json.JSONDecodeError) as problem:
            return module, str(problem), None

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.units) as pool:
        results = list(pool.map(attempt, args.modules))

    passed = failed = 0
    known = []
    for module, (unit, error, figures) in zip(args.modules, results):
        if figures:
            times = "RTL build %.0f s, RTL run %.0f s, netlist build %.0f s, netlist run %.0f s" % figures["times"]
            print(f"{module} ({unit}): {figures['clocks']} clocks compared, {figures['bits']} output bits compared, "
                  f"{figures['mismatches']} mismatches, {figures['unknown']} X outputs, "
                  f"{figures['toggled'][0]} of {figures['toggled'][1]} output bits toggled ({times})")
            for line in figures["diffs"]:
                print(f"  {line}")
            if figures["clocks"] == 0 or figures["bits"] == 0:
                error = "nothing compared"
            elif figures["mismatches"] or figures["unknown"]:
                error = (f"{figures['mismatches']} mismatching and {figures['unknown']} X output bits, "
                         f"the last in clock {figures['last']}")
        if error is None:
            print(f"PASS {module}")
            passed += 1
            if module in issues:
                print(f"NOTE {module} passes but is listed as a known issue")
        elif module in issues:
            print(f"KNOWN {module}: {error} ({issues[module]})")
            known.append(module)
        else:
            print(f"FAIL {module}: {error}")
            failed += 1

    summary = f"{passed} passed, {failed} failed"
    if known:
        summary += f" (known issues: {', '.join(known)})"
    print(summary)
    if args.result_file:
        with open(args.result_file, "w", encoding="utf-8") as handle:
            handle.write(summary + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
