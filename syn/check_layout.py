#!/usr/bin/env python3
import argparse
import re
import sys

ROUTE_LINES = {
    "violations": re.compile(r"^violations (\d+)$"),
    "routed": re.compile(r"^routed ([01])$"),
}
SIGNOFF_LINES = {
    "setup": re.compile(r"^setup (\w+) (-?\d+(?:\.\d+)?)$"),
    "hold": re.compile(r"^hold (\w+) (-?\d+(?:\.\d+)?)$"),
    "recovery": re.compile(r"^recovery (\w+) (-?\d+(?:\.\d+)?|none)$"),
    "removal": re.compile(r"^removal (\w+) (-?\d+(?:\.\d+)?|none)$"),
    "unrouted": re.compile(r"^unrouted (\d+)$"),
    "cells": re.compile(r"^cells (\d+)$"),
    "macros": re.compile(r"^macros (\d+)$"),
    "area": re.compile(r"^area (\d+(?:\.\d+)?)$"),
}
SECTIONS = {
    "route": ["route", "end"],
    "signoff": ["timing", "routing", "cells", "end"],
}


def read_report(path, kind, patterns, problems):
    """Returns (key, groups) for every line; every line must parse and every section must be there."""
    entries = []
    seen = []
    try:
        with open(path) as report:
            lines = report.read().splitlines()
    except OSError as error:
        problems.append(f"{path}: cannot be read ({error.strerror})")
        return entries
    for number, line in enumerate(lines, 1):
        if line.startswith("section "):
            seen.append(line.split(" ", 1)[1])
            continue
        for key, pattern in patterns.items():
            match = pattern.match(line)
            if match:
                entries.append((key, match.groups()))
                break
        else:
            problems.append(f"{path}:{number}: unparsed line '{line}'")
    for section in SECTIONS[kind]:
        if section not in seen:
            problems.append(f"{path}: section {section} is missing")
    if seen and seen[-1] != "end":
        problems.append(f"{path}: the report does not end with its end section")
    return entries


def read_constraints(sdc_path, netlist_path, top, problems):
    """Returns the port delays and ports by direction, the false paths and the synchronizer's flops."""
    delays = {"input": {}, "output": {}}
    ports = {"input": set(), "output": set()}
    false_paths = []
    sync_flops = set()
    clocks = set()
    try:
        with open(sdc_path) as sdc_file:
            commands = sdc_file.read().replace("\\\n", " ").splitlines()
        with open(netlist_path) as netlist_file:
            netlist = netlist_file.read()
    except OSError as error:
        problems.append(f"{error.filename}: cannot be read ({error.strerror})")
        return delays, ports, false_paths, sync_flops
    for command in commands:
        words = command.split()
        if not words:
            continue
        names = [name for braced, bare in re.findall(r"get_ports (?:\{([^}]*)\}|([^\]\s]+))", command)
                 for name in (braced or bare).split()]
        if words[0] == "create_clock":
            clocks.update(names)
        elif words[0] == "set_false_path":
            cells = set(re.findall(r"get_cells \{([^}]*)\}", command))
            false_paths.append((set(names), cells, command.count("-to") == 1 and command.count("-from") == 1))
        elif words[0] in ("set_input_delay", "set_output_delay"):
            direction = "input" if words[0] == "set_input_delay" else "output"
            value = float(words[1])
            bounds = [bound for bound in ("min", "max") if f"-{bound}" in words] or ["min", "max"]
            for name in names:
                for bound in bounds:
                    delays[direction].setdefault(name, {})[bound] = value

    # ports of the top module, a bus by its bits
    module = re.search(rf"^module {re.escape(top)}\b.*?^endmodule", netlist, re.M | re.S)
    if not module:
        problems.append(f"{netlist_path}: no module {top}")
        return delays, ports, false_paths, sync_flops
    # the synchronizer's flops are its cells with a clock pin
    for name, connections in re.findall(r"^\s*\w+\s+\\?(u_reset_sync\.\S+)\s*\((.*?)\);",
                                        module.group(0), re.M | re.S):
        if ".CLK(" in connections.replace(" ", ""):
            sync_flops.add(name)
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([\w$]+)\s*;", module.group(0), re.M):
        if msb:
            low, high = sorted((int(msb), int(lsb)))
            ports[direction].update(f"{name}[{bit}]" for bit in range(low, high + 1))
        else:
            ports[direction].add(name)
    ports["input"] -= clocks
    if not clocks:
        problems.append(f"{sdc_path}: no clock on a port")
    if not ports["input"] or not ports["output"]:
        problems.append(f"{netlist_path}: no input or no output port of {top}")
    return delays, ports, false_paths, sync_flops


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--corners", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("route_report")
    parser.add_argument("signoff_report")
    parser.add_argument("equivalence_status")
    parser.add_argument("final_sdc")
    parser.add_argument("final_netlist")
    args = parser.parse_args()

    problems = []
    corners = args.corners.split()
    if not corners:
        problems.append("no corner named")

    # ROUTER
    route = read_report(args.route_report, "route", ROUTE_LINES, problems)
    route_values = {key: groups[0] for key, groups in route}
    for key in ROUTE_LINES:
        if key not in route_values:
            problems.append(f"{args.route_report}: no {key} line")
    if route_values.get("violations", "0") != "0":
        problems.append(f"router DRC violations: {route_values['violations']}")
    if route_values.get("routed", "1") != "1":
        problems.append("the router left the design unrouted")

    # SIGN-OFF
    signoff = read_report(args.signoff_report, "signoff", SIGNOFF_LINES, problems)
    slacks = {}
    values = {}
    for key, groups in signoff:
        if key in ("setup", "hold", "recovery", "removal"):
            slacks[(key, groups[0])] = None if groups[1] == "none" else float(groups[1])
        else:
            values[key] = groups[0]
    for corner in corners:
        for check in ("setup", "hold", "recovery", "removal"):
            if (check, corner) not in slacks:
                problems.append(f"{args.signoff_report}: no {check} slack at corner {corner}")
            elif slacks[(check, corner)] is None or abs(slacks[(check, corner)]) >= 1e20:
                problems.append(f"no timed {check} path at corner {corner}")
            elif slacks[(check, corner)] < 0:
                problems.append(f"negative {check} slack at corner {corner}: {slacks[(check, corner)]} ps")
    for check, corner in slacks:
        if corner not in corners:
            problems.append(f"{args.signoff_report}: corner {corner} was not asked for")
    for key in ("unrouted", "cells", "macros", "area"):
        if key not in values:
            problems.append(f"{args.signoff_report}: no {key} line")
    if values.get("unrouted", "0") != "0":
        problems.append(f"unrouted nets: {values['unrouted']}")
    if values.get("cells") == "0":
        problems.append("the layout holds no cells")

    # PORT BUDGETS
    # Every port has its own minimum and maximum delay. An output must hold
    # at least until the earliest change that any input is credited with,
    # because the same figures stand on both sides of every connection
    # between two units.
    delays, ports, false_paths, sync_flops = read_constraints(args.final_sdc, args.final_netlist,
                                                              args.top, problems)
    for direction in ("input", "output"):
        for port in sorted(ports[direction]):
            for bound in ("min", "max"):
                if bound not in delays[direction].get(port, {}):
                    problems.append(f"{args.final_sdc}: no {bound} {direction} delay on {port}")
    input_min = [delays["input"][port]["min"] for port in ports["input"]
                 if "min" in delays["input"].get(port, {})]
    output_min = [delays["output"][port]["min"] for port in ports["output"]
                  if "min" in delays["output"].get(port, {})]
    if input_min and output_min and -max(output_min) < max(input_min):
        problems.append(f"outputs may change {-max(output_min):.2f} ps after the clock, before the "
                        f"{max(input_min):.2f} ps that inputs are credited with")

    # EXCEPTIONS
    # The one false path runs from rst_n into the reset synchronizer of a
    # block top, and takes both of its flops. A unit has none.
    excepted = set()
    for from_ports, to_cells, plain in false_paths:
        if not plain or from_ports != {"rst_n"} or not to_cells or not to_cells <= sync_flops:
            problems.append(f"{args.final_sdc}: a false path other than rst_n into the reset synchronizer")
        excepted |= to_cells
    if excepted != sync_flops:
        problems.append(f"{args.final_sdc}: the false path from rst_n takes {len(excepted)} of the "
                        f"{len(sync_flops)} flops of the reset synchronizer")

    # EQUIVALENCE
    try:
        with open(args.equivalence_status) as status_file:
            status = status_file.read().splitlines()
    except OSError as error:
        status = []
        problems.append(f"{args.equivalence_status}: cannot be read ({error.strerror})")
    if status and status != ["equivalence pass"]:
        problems.append(f"{args.equivalence_status}: {' '.join(status) or 'empty'}")
    elif not status and not any(args.equivalence_status in problem for problem in problems):
        problems.append(f"{args.equivalence_status}: empty")

    # SUMMARY
    for (check, corner), slack in sorted(slacks.items()):
        if slack is not None:
            print(f"layout: worst {check} slack at {corner}: {slack:.2f} ps")
    if input_min and output_min:
        print(f"layout: minimum delays: inputs {max(input_min):.2f} ps, outputs {max(output_min):.2f} ps")
    print(f"layout: false paths into the reset synchronizer's {len(sync_flops)} flops: {len(excepted)}")
    for key in ("cells", "macros", "area", "unrouted"):
        if key in values:
            print(f"layout: {key}: {values[key]}")
    if "violations" in route_values:
        print(f"layout: router DRC violations: {route_values['violations']}")
    if status:
        print(f"layout: {' '.join(status)}")
    for problem in problems:
        print(f"layout check: {problem}")
    print("layout check: " + ("failed" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
