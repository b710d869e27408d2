#!/usr/bin/env python3
"""Write a port model of each unit netlist: every input bit ends in a flip-flop, every output bit starts at one.

Outputs that the unit's timing report lists as reached from an input start at flip-flops named model_through_*,
so that the parent's timing can list where they go.
"""

import argparse
import re

FLOP = "DFFHQNx1_ASAP7_75t_R"
CLOCK = "i_clk"


def ports(path):
    with open(path) as handle:
        text = handle.read()
    header = re.search(r"^module (\S+)\((.*?)\);", text, re.M | re.S)
    if header is None:
        raise SystemExit(f"port_models: no module header in {path}")
    name = header.group(1)
    declared = {}
    for direction, msb, lsb, port in re.findall(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);", text, re.M):
        declared[port] = (direction, int(msb) if msb else None, int(lsb) if lsb else None)
    order = [port.strip() for port in header.group(2).split(",")]
    missing = [port for port in order if port not in declared]
    if missing:
        raise SystemExit(f"port_models: undeclared ports {missing} in {path}")
    return name, [(port,) + declared[port] for port in order]


def feedthrough(path):
    with open(path) as handle:
        text = handle.read()
    if not re.search(r"^sta done$", text, re.M):
        raise SystemExit(f"port_models: timing run in {path} did not finish")
    section = re.search(r"^begin feedthrough\n(.*?)^end feedthrough$", text, re.M | re.S)
    if section is None:
        raise SystemExit(f"port_models: no feedthrough section in {path}")
    body = section.group(1)
    if "No paths found." in body:
        return set()
    found = set()
    for row in body.split("-" * 20)[-1].strip().splitlines():
        fields = row.split()
        if not fields or fields[0].startswith("-"):
            continue
        if len(fields) < 5 or fields[1] != "(output)":
            raise SystemExit(f"port_models: unexpected feedthrough line in {path}: {row}")
        found.add(fields[0])
    if not found:
        raise SystemExit(f"port_models: empty feedthrough section in {path}")
    return found


def bits(port, msb, lsb):
    if msb is None:
        return [port]
    step = 1 if lsb <= msb else -1
    return [f"{port}[{index}]" for index in range(lsb, msb + step, step)]


def model(path, report):
    name, port_list = ports(path)
    through = feedthrough(report)
    lines = [f"module {name}({', '.join(port for port, *_ in port_list)});"]
    for port, direction, msb, lsb in port_list:
        if direction == "inout":
            raise SystemExit(f"port_models: inout port {port} in {path}")
        width = "" if msb is None else f"[{msb}:{lsb}] "
        lines.append(f"  {direction} {width}{port};")

    # flip-flops named after their port bits, so that reports name the pins
    for port, direction, msb, lsb in port_list:
        if port == CLOCK:
            continue
        for bit in bits(port, msb, lsb):
            if direction == "input":
                lines.append(f"  {FLOP} \\model_in_{bit} (.CLK({CLOCK}), .D({bit}), .QN());")
            else:
                kind = "through" if bit in through else "out"
                through.discard(bit)
                lines.append(f"  {FLOP} \\model_{kind}_{bit} (.CLK({CLOCK}), .D(1'b0), .QN({bit}));")
    if through:
        raise SystemExit(f"port_models: feedthrough outputs {sorted(through)} of {report} are not outputs of {name}")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", nargs=2, action="append", required=True, metavar=("NETLIST", "REPORT"))
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    text = "".join(model(path, report) for path, report in args.unit)
    with open(args.out, "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
