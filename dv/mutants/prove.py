#!/usr/bin/env python3
"""Sequential equivalence of one RTL unit against a mutated copy, proved with SymbiYosys.

Usage: prove.py GOLD_ROOT GATE_ROOT FILE OUT_DIR [NAME=VALUE ...]

GOLD_ROOT and GATE_ROOT each hold an rtl/ folder with ajk.f. FILE (rtl/ajk_x.v) names the
unit, whose module has the file's name. NAME=VALUE overrides a parameter of the unit in both
copies, such as LANES=2. TOP=MODULE proves the wrapper dv/formal/MODULE.sv instead, which holds
the unit together with the logic that drives it and may carry assumptions of its own. Exit
status 0 means the proof passed, 1 that it failed or gave no answer, 2 that it could not be
set up.
"""

import json
import os
import re
import subprocess
import sys
from pathlib import Path

CLOCK = "clk"
RESET = "rst_n"
ENGINE = "abc pdr"
TIMEOUT = int(os.environ.get("MUTANTS_PROOF_TIMEOUT", "900"))

# Flops with an asynchronous reset or load are left out. Their output shows the reset value
# while reset is asserted, so an equal start would assume that the reset values are equal.
FF_TYPES = re.compile(r"^\$(ff|dff|dffe|sdff|sdffe|sdffce)$")


def run(command, cwd, log):
    with open(log, "w") as out:
        return subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT).returncode


def elaborate(root, module, name, params, out, wrapper_file=""):
    """Reads one RTL copy, flattens the unit, maps its memories to flops and renames it.

    Undefined constants, also those of out-of-range selects, become zero in both copies alike,
    because the AIGER model takes no x and a free value on each side would tell the copies apart
    where the RTL does not.
    """
    overrides = " ".join(f"-G {p}" for p in params)
    script = (
        f"read_slang -f rtl/ajk.f {wrapper_file} --top {module} {overrides}; "
        f"hierarchy -top {module}; prep -top {module}; flatten; memory; "
        f"techmap t:$shiftx t:$bmux; opt_expr; setundef -zero; opt_clean; "
        f"rename {module} {name}; "
        f"write_rtlil {out}/{name}.il; write_json {out}/{name}.json"
    )
    return run(["yosys", "-q", "-p", script], root, out / f"{name}.log")


def netlist(rtlil_file, name):
    """The elaborated unit without source positions, under a common module name."""
    lines = rtlil_file.read_text().replace(f"\\{name}", "\\unit").split("\n")
    return [line for line in lines if "attribute \\src" not in line and not line.startswith("autoidx")]


def ports(json_file, name):
    module = json.loads(json_file.read_text())["modules"][name]
    return [(port, info["direction"], len(info["bits"])) for port, info in module["ports"].items()]


def wrapper(port_list):
    """Both copies on shared inputs, reset held in the first cycle, outputs compared after it."""
    inputs = [p for p in port_list if p[1] == "input"]
    outputs = [p for p in port_list if p[1] == "output"]
    if [p for p in port_list if p[1] not in ("input", "output")]:
        raise ValueError("inout ports are not handled")
    has_clock = any(p[0] == CLOCK for p in inputs)
    has_reset = any(p[0] == RESET for p in inputs)
    if has_reset and not has_clock:
        raise ValueError(f"unit has {RESET} but no {CLOCK}")

    def width(bits):
        return f"[{bits - 1}:0] " if bits > 1 else ""

    # a combinational unit gets a clock of the miter's own, which only counts cycles
    miter_inputs = inputs if has_clock else [(CLOCK, "input", 1)] + inputs
    lines = ["module miter ("]
    lines += [f"    input wire {width(w)}{n}," for n, _, w in miter_inputs[:-1]]
    lines += [f"    input wire {width(miter_inputs[-1][2])}{miter_inputs[-1][0]}", ");", ""]
    for copy in ("gold", "gate"):
        lines += [f"    wire {width(w)}{copy}_{n};" for n, _, w in outputs]
    lines.append("")
    for copy in ("gold", "gate"):
        connections = [f".{n}({n})" for n, _, _ in inputs] + [f".{n}({copy}_{n})" for n, _, _ in outputs]
        lines.append(f"    unit_{copy} {copy} (")
        lines.append(",\n".join(f"        {c}" for c in connections))
        lines.append("    );")
    running = RESET if has_reset else "1'b1"
    lines += [
        "",
        "    reg       first = 1'b1;",
        "    reg [2:0] released = 3'd0;",
        "",
        f"    always @(posedge {CLOCK}) begin",
        "        first <= 1'b0;",
        f"        if (!first && {running} && released != 3'd7) released <= released + 3'd1;",
        "    end",
        "",
        "    always @(*) begin",
        f"        if (first) assume (!{RESET});" if has_reset else "",
        "        if (!first) begin" if has_reset else "        begin",
    ]
    lines += [f"            same_{n}: assert (gold_{n} == gate_{n});" for n, _, _ in outputs]
    lines += [
        "        end",
        "",
        "        // the assumptions leave room for traffic after reset",
        "        if (released == 3'd4) cover (1'b1);",
        "    end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def pair_state(rtlil):
    """Assumes that every flop of the mutated copy starts equal to its twin in the original.

    Flops are paired by the name of the signal they drive. A flop without a twin keeps an
    unconstrained start value, which can only make a proof harder.
    """
    lines = rtlil.split("\n")
    start = next(i for i, line in enumerate(lines) if line.strip() == "module \\miter")
    end = next(i for i in range(start, len(lines)) if lines[i] == "end")
    flops = {}
    cell = None
    for line in lines[start:end]:
        words = line.split()
        if words[:1] == ["cell"]:
            cell = {"type": words[1], "q": None, "width": None}
        elif cell is not None and words[:2] == ["parameter", "\\WIDTH"]:
            cell["width"] = words[2]
        elif cell is not None and words[:2] == ["connect", "\\Q"]:
            cell["q"] = " ".join(words[2:])
        elif words == ["end"] and cell is not None:
            if FF_TYPES.match(cell["type"]) and cell["q"]:
                flops[cell["q"]] = cell
            cell = None

    added = []
    count = 0
    for q, cell in flops.items():
        if "\\gold." not in q:
            continue
        twin = q.replace("\\gold.", "\\gate.")
        if twin not in flops or flops[twin]["width"] != cell["width"]:
            continue
        width = int(cell["width"], 0) if cell["width"].isdigit() else int(cell["width"].split("'")[-1], 2)
        added += [
            f"  wire $start_equal{count}",
            f"  cell $eq $start_compare{count}",
            "    parameter \\A_SIGNED 0",
            "    parameter \\B_SIGNED 0",
            f"    parameter \\A_WIDTH {width}",
            f"    parameter \\B_WIDTH {width}",
            "    parameter \\Y_WIDTH 1",
            f"    connect \\A {q}",
            f"    connect \\B {twin}",
            f"    connect \\Y $start_equal{count}",
            "  end",
            f"  cell $assume $start_assume{count}",
            f"    connect \\A $start_equal{count}",
            "    connect \\EN \\first",
            "  end",
        ]
        count += 1
    unpaired = sum(1 for q in flops if "\\gold." in q) - count
    return "\n".join(lines[:end] + added + lines[end:]), count, unpaired


def sby_file():
    return "\n".join([
        "[tasks]",
        "prove",
        "cover",
        "",
        "[options]",
        "prove: mode prove",
        "cover: mode cover",
        "cover: depth 8",
        f"timeout {TIMEOUT}",
        "",
        "[engines]",
        f"prove: {ENGINE}",
        "cover: smtbmc yices",
        "",
        "[script]",
        "read_rtlil miter.il",
        "prep -top miter",
        "",
        "[files]",
        "miter.il",
        "",
    ])


def main():
    if len(sys.argv) < 5:
        print(__doc__.strip().split("\n\n")[1], file=sys.stderr)
        return 2
    gold_root, gate_root = Path(sys.argv[1]).resolve(), Path(sys.argv[2]).resolve()
    unit_file, out = sys.argv[3], Path(sys.argv[4]).resolve()
    params = [p for p in sys.argv[5:] if not p.startswith("TOP=")]
    tops = [p.split("=", 1)[1] for p in sys.argv[5:] if p.startswith("TOP=")]
    module = tops[-1] if tops else Path(unit_file).stem
    wrapper_file = f"dv/formal/{module}.sv" if tops else ""
    out.mkdir(parents=True, exist_ok=True)
    # abc can hang under a long temporary path
    os.environ["TMPDIR"] = "/tmp"

    # BOTH COPIES
    for root, name in ((gold_root, "unit_gold"), (gate_root, "unit_gate")):
        if elaborate(root, module, name, params, out, wrapper_file) != 0:
            print(f"{module}: {name} does not elaborate, see {out}/{name}.log")
            return 2
    # A line that the parameters leave out of the elaboration changes nothing at all.
    if netlist(out / "unit_gold.il", "unit_gold") == netlist(out / "unit_gate.il", "unit_gate"):
        where = ", ".join(params) if params else "full size"
        print(f"{module} at {where}: proof PASS, both copies elaborate to the same netlist")
        return 0

    gold_ports = ports(out / "unit_gold.json", "unit_gold")
    if gold_ports != ports(out / "unit_gate.json", "unit_gate"):
        print(f"{module}: the copies have different ports")
        return 1

    # MITER
    (out / "miter.sv").write_text(wrapper(gold_ports))
    script = (
        f"read_rtlil {out}/unit_gold.il; read_rtlil {out}/unit_gate.il; "
        f"read_verilog -formal -sv {out}/miter.sv; hierarchy -top miter; proc; flatten; "
        f"opt_clean; write_rtlil {out}/flat.il"
    )
    if run(["yosys", "-q", "-p", script], out, out / "miter.log") != 0:
        print(f"{module}: miter does not build, see {out}/miter.log")
        return 2
    text, paired, unpaired = pair_state((out / "flat.il").read_text())
    (out / "miter.il").write_text(text)

    # PROOF
    (out / "miter.sby").write_text(sby_file())
    results = {}
    for task in ("prove", "cover"):
        run(["sby", "-f", "miter.sby", task], out, out / f"{task}.log")
        done = re.findall(r"DONE \((\w+), rc=\d+\)", (out / f"{task}.log").read_text())
        results[task] = done[-1] if done else "ERROR"
    where = ", ".join(params) if params else "full size"
    print(f"{module} at {where}: proof {results['prove']}, reset release cover {results['cover']} "
          f"({paired} flops start equal, {unpaired} without a twin)")
    if results["prove"] == "FAIL":
        log = (out / "prove.log").read_text()
        for name in sorted(set(re.findall(r"Assert failed in miter: .*?same_(\w+)", log))):
            print(f"  output differs: {name}")
    return 0 if results == {"prove": "PASS", "cover": "PASS"} else 1


if __name__ == "__main__":
    sys.exit(main())
