#!/usr/bin/env python3
import argparse
import json
import os
import re
import subprocess
import sys
import time

from gls import CLOCK, PLATFORM_CELLS, known_issues, netlist_ports

STIM = "crb_gls_dfe_top_stim"
SUITE = "gls"
# top parameters that the stimulus module takes as well
STIM_PARAMETERS = ("NUM_CHAINS", "NUM_CARRIERS")


def netlist_files(syn, top, stubbed):
    # units of the stubbed modules are replaced whole, with everything below them that nothing else uses
    with open(os.path.join(syn, "hier", top, "units.json"), encoding="utf-8") as handle:
        units = {unit["unit"]: unit for unit in json.load(handle)}
    if top not in units:
        raise RuntimeError(f"{top}: no such unit in {syn}")
    unknown = set(stubbed) - {unit["definition"] for unit in units.values()}
    if unknown:
        raise RuntimeError(f"stubbed modules {sorted(unknown)} are not in {top}")
    kept, stubs = [], []

    def walk(name):
        if name in kept or name in stubs:
            return
        if units[name]["definition"] in stubbed:
            stubs.append(name)
            return
        kept.append(name)
        for child in units[name]["children"]:
            walk(child)

    walk(top)
    paths = [os.path.join(syn, name, "netlist.v") for name in kept + stubs]
    missing = [path for path in paths if not os.path.exists(path)]
    if missing:
        raise RuntimeError(f"{len(missing)} of {len(paths)} netlists missing, the first {missing[0]}")
    return paths[:len(kept)], {name: os.path.join(syn, name, "netlist.v") for name in stubs}


def stub_module(unit, path, module=None):
    lines = [f"module {module or unit} ("]
    ports = netlist_ports(path, unit)
    lines.append(",\n".join(f"    {name}" for name, _, _ in ports))
    lines.append(");")
    for name, direction, width in ports:
        lines.append(f"  {direction} [{width - 1}:0] {name};")
    for name, direction, width in ports:
        if direction == "output":
            lines.append(f"  assign {name} = {{{width}{{1'bx}}}};")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def cell_count(paths, top):
    # instances per module, then flattened from the top
    contents = {}
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
        for match in re.finditer(r"^module\s+(\S+?)\s*\((.*?)^endmodule", text, re.M | re.S):
            counts = {}
            for instance in re.finditer(r"^\s+([A-Za-z_][\w$]*)\s+(?:\\\S+|[A-Za-z_][\w$]*)\s*\(", match.group(2), re.M):
                counts[instance.group(1)] = counts.get(instance.group(1), 0) + 1
            contents[match.group(1)] = counts
    cells = {}
    macros = {}

    def walk(module, weight):
        for child, count in contents[module].items():
            if child in contents:
                walk(child, weight * count)
            elif child.endswith("_ASAP7_75t_R"):
                cells[child] = cells.get(child, 0) + weight * count
            else:
                macros[child] = macros.get(child, 0) + weight * count

    walk(top, 1)
    flops = sum(count for name, count in cells.items() if name.startswith(("DFF", "DHL", "DLL", "SDF")))
    return sum(cells.values()), flops, macros


def testbench(top, ports, parameters, dumps):
    lines = ["`timescale 1ns / 1ps", "", "module crb_gls_dfe_top_tb;", ""]
    for name, _, width in ports:
        lines.append(f"  wire [{width - 1}:0] {name};")
    lines.append("")
    connections = ",\n".join(f"      .{name}({name})" for name, _, _ in ports)
    lines.append(f"  {top} u_dut (\n{connections}\n  );")
    lines.append("")
    settings = ",\n".join(f"      .{key}({value})" for key, value in parameters.items())
    lines.append(f"  {STIM} #(\n{settings}\n  ) u_stim (\n{connections}\n  );")
    lines.append("")
    if dumps:
        lines.append("  initial begin")
        lines.append("    $dumpfile(\"dump.vcd\");")
        for scope in dumps:
            lines.append(f"    $dumpvars(1, {scope});")
        lines.append("  end")
        lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def rtl_testbench(ports, types, parameters, top_parameters):
    # the RTL's unpacked array ports flattened as the netlist has them, left element at the top
    lines = ["module crb_gls_dfe_top_rtl_tb;", ""]
    for name, _, width in ports:
        base, dims = types[name]
        lines.append(f"  {base} {name} {dims};" if dims else f"  {base} {name};")
        lines.append(f"  logic [{width - 1}:0] flat_{name};")
    lines.append("")
    for name, direction, _ in ports:
        if direction == "output":
            lines.append(f"  assign flat_{name} = {{>>{{{name}}}}};")
        else:
            lines.append(f"  assign {{>>{{{name}}}}} = flat_{name};")
    lines.append("")
    settings = ",\n".join(f"      .{key}({value})" for key, value in top_parameters.items())
    connections = ",\n".join(f"      .{name}({name})" for name, _, _ in ports)
    lines.append(f"  crb_dfe_top #(\n{settings}\n  ) u_dut (\n{connections}\n  );")
    lines.append("")
    settings = ",\n".join(f"      .{key}({value})" for key, value in parameters.items())
    connections = ",\n".join(f"      .{name}(flat_{name})" for name, _, _ in ports)
    lines.append(f"  {STIM} #(\n{settings}\n  ) u_stim (\n{connections}\n  );")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def rtl_ports(file_list, top_parameters, work):
    out = os.path.join(work, "ports.json")
    overrides = [item for key, value in top_parameters.items() for item in ("-G", f"{key}={value}")]
    subprocess.run(["slang", "--top", "crb_dfe_top", "-F", file_list, "-q", "--ast-json", out,
                    "--ast-json-scope", "crb_dfe_top"] + overrides, check=True)
    with open(out, encoding="utf-8") as handle:
        tree = json.load(handle)
    ports = {}
    for member in tree["body"]["members"]:
        if member.get("kind") == "Port":
            base, _, dims = member["type"].split(" ")[-1].partition("$")
            ports[member["name"]] = (base, dims)
    return ports


def measured(command, log, limit_seconds, memory_bytes, cwd=None):
    # wall time and peak memory from /usr/bin/time, the address space capped with prlimit
    figures = log + ".time"
    wrapped = ["/usr/bin/time", "-v", "-o", figures, "prlimit", f"--as={memory_bytes}", "--"] + command
    started = time.monotonic()
    with open(log, "w", encoding="utf-8") as handle:
        try:
            status = subprocess.run(wrapped, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd,
                                    timeout=limit_seconds, check=False).returncode
        except subprocess.TimeoutExpired:
            status = "time-out"
    wall = time.monotonic() - started
    peak = None
    if os.path.exists(figures):
        with open(figures, encoding="utf-8") as handle:
            match = re.search(r"Maximum resident set size \(kbytes\): (\d+)", handle.read())
        if match:
            peak = int(match.group(1)) / 1024 / 1024
    return status, wall, peak


def parse_checks(log):
    with open(log, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    checks = [(name, int(clocks), int(failed)) if clocks else (name, None, reason)
              for name, clocks, failed, reason
              in re.findall(r"^CHECK (\S+) (?:clocks (\d+) failed (\d+)|skipped: (.+))$", text, re.M)]
    done = re.search(r"^GLS-TOP done clocks (\d+)$", text, re.M)
    failures = [line for line in text.splitlines() if line.startswith("FAIL")]
    return checks, int(done.group(1)) if done else None, failures


def report(label, checks, clocks, failures, issues, name):
    passed = failed = 0
    known = []
    if clocks is None or not checks:
        print(f"FAIL {label}: the run did not finish")
        return 0, 1, known
    for line in failures:
        print(f"  {line}")
    for check, counted, bad in checks:
        key = f"{name}.{check}"
        if counted is None:
            print(f"SKIP {label} {check}: {bad}")
            continue
        if counted == 0:
            error = "nothing checked"
        elif bad:
            error = f"{bad} of {counted} clocks failed"
        else:
            error = None
        if error is None:
            print(f"PASS {label} {check} ({counted} clocks)")
            passed += 1
        elif key in issues:
            print(f"KNOWN {label} {check}: {error} ({issues[key]})")
            known.append(key)
        else:
            print(f"FAIL {label} {check}: {error}")
            failed += 1
    return passed, failed, known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--syn", required=True, help="synthesis folder of the reduced top")
    parser.add_argument("--top", default="crb_dfe_top")
    parser.add_argument("--params", nargs="+", required=True, help="top parameters as in TOP_PARAMS: NAME VALUE ...")
    parser.add_argument("--work", required=True)
    parser.add_argument("--file-list", default="rtl/crb_dfe.f")
    parser.add_argument("--macros", default="dv/macros")
    parser.add_argument("--stim", default=os.path.join(os.path.dirname(os.path.abspath(__file__)), f"{STIM}.sv"))
    parser.add_argument("--flow-home", default=os.environ.get("FLOW_HOME", ""))
    parser.add_argument("--reset-clocks", type=int, default=4)
    parser.add_argument("--clocks", type=int, default=40)
    parser.add_argument("--rtl", action="store_true", help="run the same checks on the RTL in Verilator first")
    parser.add_argument("--run", nargs="+", default=["whole="], metavar="NAME=MODULE,...",
                        help="netlist runs, each with the modules whose units are replaced by stubs that drive X")
    parser.add_argument("--dump", nargs="*", default=[], metavar="SCOPE",
                        help="scopes of the netlist testbench whose nets go to dump.vcd, for tracing an X")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--memory-gb", type=float, default=9.0)
    parser.add_argument("--hours", type=float, default=4.0)
    parser.add_argument("--iverilog", default="iverilog")
    parser.add_argument("--vvp", default="vvp")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--result-file", default="")
    args = parser.parse_args()
    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)
    runs = [(name, [module for module in modules.split(",") if module])
            for name, _, modules in (item.partition("=") for item in args.run)]
    limit = int(args.hours * 3600)
    memory = int(args.memory_gb * 2**30)

    version = subprocess.run([args.iverilog, "-V"], capture_output=True, text=True, check=False).stdout
    match = re.search(r"Icarus Verilog version (\d+)", version)
    if not match or int(match.group(1)) < 13:
        print(f"FAIL {args.iverilog} is not Icarus Verilog 13 or later: {version.splitlines()[:1]}")
        return 1

    if len(args.params) % 2:
        raise RuntimeError(f"--params {' '.join(args.params)} is not a list of names and values")
    top_parameters = {key: int(value) for key, value in zip(args.params[0::2], args.params[1::2])}
    fields = [("NUM_CHAINS", 0), ("NUM_CARRIERS", 4), ("NUM_STAGES", 8), ("NUM_GENERATORS", 12),
              ("NUM_BRANCHES", 16)]
    config = sum(top_parameters[key] << shift for key, shift in fields)
    parameters = {key: top_parameters[key] for key in STIM_PARAMETERS}
    parameters.update({"CONFIG": f"32'h{config:08X}", "RESET_CLOCKS": args.reset_clocks, "CLOCKS": args.clocks})

    syn = os.path.abspath(args.syn)
    ports = netlist_ports(os.path.join(syn, args.top, "netlist.v"), args.top)
    if CLOCK not in [name for name, _, _ in ports]:
        raise RuntimeError(f"{args.top}: no {CLOCK} port")
    try:
        netlists, _ = netlist_files(syn, args.top, [])
        cells, flops, macros = cell_count(netlists, args.top)
        print(f"{args.top}: {len(netlists)} netlists, {cells} standard cells of which {flops} flip-flops, "
              f"macros {', '.join(f'{count} {name}' for name, count in sorted(macros.items())) or 'none'}")
    except RuntimeError as problem:
        print(f"{args.top}: the whole design cannot be counted, {problem}")

    issues = known_issues(args.known, SUITE)
    passed = failed = 0
    known = []

    if args.rtl:
        rtl_work = os.path.join(work, "rtl")
        os.makedirs(rtl_work, exist_ok=True)
        types = rtl_ports(os.path.abspath(args.file_list), top_parameters, rtl_work)
        if set(types) != {name for name, _, _ in ports}:
            raise RuntimeError(f"RTL ports {sorted(set(types) ^ {name for name, _, _ in ports})} differ from the netlist")
        bench = os.path.join(rtl_work, "crb_gls_dfe_top_rtl_tb.sv")
        with open(bench, "w", encoding="utf-8") as handle:
            handle.write(rtl_testbench(ports, types, dict(parameters, FROM_X=0), top_parameters))
        status, build_time, build_peak = measured(
            ["verilator", "--binary", "--timing", "--assert", "--x-initial", "unique", "--x-assign", "unique",
             "--timescale", "1ns/1ps", "-Wno-fatal", "-j", str(args.jobs), "--top-module", "crb_gls_dfe_top_rtl_tb",
             "--Mdir", os.path.join(rtl_work, "obj"), "-o", "rtl_tb", "-F", os.path.abspath(args.file_list),
             args.stim, bench], os.path.join(rtl_work, "build.log"), limit, memory)
        if status != 0:
            print(f"FAIL RTL build ({status}), see {rtl_work}/build.log")
            failed += 1
        else:
            log = os.path.join(rtl_work, "sim.log")
            status, run_time, _ = measured([os.path.join(rtl_work, "obj", "rtl_tb"), "+verilator+rand+reset+2"],
                                           log, limit, memory)
            print(f"RTL: build {build_time:.0f} s, run {run_time:.1f} s, exit {status}")
            checks, clocks, failures = parse_checks(log)
            counts = report("rtl", checks, clocks, failures, issues, "crb_dfe_top-rtl")
            passed, failed, known = passed + counts[0], failed + counts[1] + (status != 0), known + counts[2]

    cell_dir = os.path.join(args.flow_home, PLATFORM_CELLS)
    if not args.flow_home or not os.path.isdir(cell_dir):
        raise RuntimeError(f"no ASAP7 cell models in {cell_dir}, FLOW_HOME is not set")
    models = sorted(os.path.join(cell_dir, name) for name in os.listdir(cell_dir) if "RVT" in name and name.endswith(".v"))
    models.append(os.path.join(cell_dir, "empty.v"))
    # the platform's models above define the standard cells, so the hold buffer model is left out
    macro_models = sorted(os.path.join(os.path.abspath(args.macros), name) for name in os.listdir(args.macros)
                          if name.endswith(".sv") and not name.endswith("_ASAP7_75t_R.sv"))

    for run_name, stubbed in runs:
        run_work = os.path.join(work, run_name)
        os.makedirs(run_work, exist_ok=True)
        modules = [item for item in stubbed if not re.search(r"[.\[]", item)]
        instances = [item for item in stubbed if item not in modules]
        kept, stubs = netlist_files(syn, args.top, modules)
        stub_text = "".join(stub_module(unit, path) for unit, path in sorted(stubs.items()))

        # single instances of the top are stubbed in a copy of the top's netlist
        if instances:
            with open(kept[0], encoding="utf-8") as handle:
                text = handle.read()
            for instance in instances:
                pattern = r"^(\s+)(\S+)(\s+\\" + re.escape(instance) + r"\s+\()"
                match = re.search(pattern, text, re.M)
                if not match:
                    raise RuntimeError(f"no instance {instance} in {kept[0]}")
                unit = match.group(2)
                text = text[:match.start()] + match.group(1) + unit + "__x_stub" + match.group(3) + text[match.end():]
                if unit + "__x_stub" not in stubs:
                    stubs[unit + "__x_stub"] = None
                    stub_text += stub_module(unit, os.path.join(syn, unit, "netlist.v"), unit + "__x_stub")
            kept[0] = os.path.join(run_work, "top_netlist.v")
            with open(kept[0], "w", encoding="utf-8") as handle:
                handle.write(text)
        run_cells, run_flops, run_macros = cell_count(kept, args.top)
        stubbed_instances = {name: run_macros.pop(name) for name in stubs}
        print(f"{run_name}: {run_cells} standard cells of which {run_flops} flip-flops, "
              f"macros {', '.join(f'{count} {name}' for name, count in sorted(run_macros.items())) or 'none'}, "
              f"stubbed {', '.join(f'{count} {name}' for name, count in sorted(stubbed_instances.items())) or 'none'}")
        stub_file = os.path.join(run_work, "stubs.v")
        with open(stub_file, "w", encoding="utf-8") as handle:
            handle.write(stub_text)
        settings = dict(parameters)
        mask = 0 if "crb_tx_chain" in modules else (1 << top_parameters["NUM_CHAINS"]) - 1
        for instance in instances:
            chain = re.fullmatch(r"g_chain\[(\d+)\]\.u_chain", instance)
            if chain:
                mask &= ~(1 << int(chain.group(1)))
        settings["CHAIN_MASK"] = f"4'h{mask:X}"
        settings["CHECK_ENGINE"] = int("crb_adapt_engine" not in stubbed)
        bench = os.path.join(run_work, "crb_gls_dfe_top_tb.v")
        with open(bench, "w", encoding="utf-8") as handle:
            handle.write(testbench(args.top, ports, settings, args.dump))

        # every flip-flop and macro word starts at X, nothing is initialized
        image = os.path.join(run_work, "top_tb.vvp")
        status, build_time, build_peak = measured(
            [args.iverilog, "-g2012", "-DCRB_MACRO_X", "-o", image, "-s", "crb_gls_dfe_top_tb"]
            + models + macro_models + kept + [stub_file, args.stim, bench], os.path.join(run_work, "build.log"),
            limit, memory)
        print(f"{run_name} build: {build_time:.0f} s, peak {build_peak or 0:.2f} GB, exit {status}")
        if status != 0:
            print(f"FAIL {run_name} build ({status}), see {run_work}/build.log")
            failed += 1
            continue
        log = os.path.join(run_work, "sim.log")
        status, run_time, run_peak = measured([args.vvp, "-n", image], log, limit, memory, cwd=run_work)
        checks, clocks, failures = parse_checks(log)
        rate = clocks / run_time if clocks else 0
        print(f"{run_name} run: {clocks} clocks in {run_time:.0f} s ({rate:.3f} clocks/s), "
              f"peak {run_peak or 0:.2f} GB, exit {status}")
        counts = report(run_name, checks, clocks, failures, issues, f"crb_dfe_top-{run_name}")
        passed, failed, known = passed + counts[0], failed + counts[1] + (status != 0), known + counts[2]

    summary = f"{passed} passed, {failed} failed"
    if known:
        summary += f" (known issues: {', '.join(known)})"
    print(summary)
    if args.result_file:
        with open(args.result_file, "w", encoding="utf-8") as handle:
            handle.write(summary + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (RuntimeError, OSError, subprocess.CalledProcessError, json.JSONDecodeError) as problem:
        print(f"FAIL {problem}")
        sys.exit(1)
