#!/usr/bin/env python3
"""Sequential equivalence of one RTL unit against a mutated copy, proved with SymbiYosys.

Usage: prove.py GOLD_ROOT GATE_ROOT FILE OUT_DIR [NAME=VALUE ...] [TOP=MODULE]
                [--equal-state] [--differ-when=FLOP:TERMS ...] [--induction=DEPTH]

GOLD_ROOT and GATE_ROOT each hold an rtl/ folder with ajk.f. FILE (rtl/ajk_x.v) names the
unit, whose module has the file's name. NAME=VALUE overrides a parameter of the unit in both
copies, such as LANES=2. TOP=MODULE proves the wrapper dv/formal/MODULE.sv instead, which holds
the unit together with the logic that drives it and may carry assumptions of its own. Exit
status 0 means the proof passed, 1 that it failed or gave no answer, 2 that it could not be
set up.

--equal-state also asserts in every cycle that every flop of the mutated copy equals its
twin, and makes each of these flops a cut point (see equal_state). Flops whose own definition
differs between the copies are left out. --differ-when=FLOP:TERMS implies --equal-state and
asserts the named flop equal to its twin as well, though not as a cut point, except where
every term holds, each term NAME=VALUE or NAME=LOW..HIGH over the original copy's signals
(host_commit_state_q=0..6). These assertions are proved together with the outputs, so they
only strengthen the proof. --induction=DEPTH proves by k-induction to that depth in place of
pdr. Both are unbounded.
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
INDUCTION_ENGINE = "smtbmc bitwuzla"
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


# STATE EQUALITY
FLOP_CELL = re.compile(r"^\$(a?l?dffs?r?e?|s?dffc?e?|ff)$")


def flop_cells(lines):
    """Every flop cell of the flat miter by the signal it drives, with its parameters and
    constant inputs."""
    flops = {}
    cell = None
    for number, line in enumerate(lines):
        words = line.split()
        if words[:1] == ["cell"]:
            cell = {"type": words[1], "q": None, "params": []}
        elif cell is not None and words[:1] == ["parameter"]:
            cell["params"].append(" ".join(words[1:]))
        elif cell is not None and words[:2] == ["connect", "\\Q"]:
            cell["q"] = " ".join(words[2:])
            cell["line"] = number
        elif cell is not None and words[:1] == ["connect"] and words[2:3] and words[2][0].isdigit():
            # a constant load value, such as a reset value
            cell["params"].append(" ".join(words[1:]))
        elif words == ["end"] and cell is not None:
            if FLOP_CELL.match(cell["type"]) and cell["q"]:
                flops[cell["q"]] = cell
            cell = None
    return flops


def wire_width(lines, name):
    for line in lines:
        words = line.split()
        if words[:1] == ["wire"] and words[-1] == name:
            return int(words[2]) if words[1] == "width" else 1
    raise ValueError(f"no signal {name} in the miter")


def compare_cell(kind, wire, signal, width, value):
    return [
        f"  wire {wire}",
        f"  cell {kind} {wire}_cell",
        "    parameter \\A_SIGNED 0",
        "    parameter \\B_SIGNED 0",
        f"    parameter \\A_WIDTH {width}",
        f"    parameter \\B_WIDTH {width}",
        "    parameter \\Y_WIDTH 1",
        f"    connect \\A {signal}",
        f"    connect \\B {width}'{value:0{width}b}",
        f"    connect \\Y {wire}",
        "  end",
    ]


def and_cell(wire, a, b):
    return [
        f"  wire {wire}",
        f"  cell $and {wire}_cell",
        "    parameter \\A_SIGNED 0",
        "    parameter \\B_SIGNED 0",
        "    parameter \\A_WIDTH 1",
        "    parameter \\B_WIDTH 1",
        "    parameter \\Y_WIDTH 1",
        f"    connect \\A {a}",
        f"    connect \\B {b}",
        f"    connect \\Y {wire}",
        "  end",
    ]


def differ_condition(lines, spec, added):
    """Cells for the original copy's state in which the named flop may differ from its twin.

    spec is FLOP:TERM[,TERM], each TERM NAME=VALUE or NAME=LOW..HIGH over signals of the
    unit. Returns the flop and the wire that is 1 in that state.
    """
    flop, terms = spec.split(":", 1)
    result = None
    for index, term in enumerate(terms.split(",")):
        name, low, high = re.match(r"^([\w.\[\]]+)=(\d+)(?:\.\.(\d+))?$", term).groups()
        signal = f"\\gold.{name}"
        width = wire_width(lines, signal)
        wire = f"$differ_{len(added)}_{index}"
        if high is None:
            added += compare_cell("$eq", wire, signal, width, int(low))
        else:
            added += compare_cell("$ge", f"{wire}_low", signal, width, int(low))
            added += compare_cell("$le", f"{wire}_high", signal, width, int(high))
            added += and_cell(wire, f"{wire}_low", f"{wire}_high")
        if result is not None:
            added += and_cell(f"{wire}_and", result, wire)
            wire = f"{wire}_and"
        result = wire
    return flop, result


def equal_state(rtlil, differ_specs=()):
    """Asserts in every cycle that each flop of the mutated copy equals its twin.

    A flop whose cell differs from its twin (such as a changed reset value) is left free,
    and so is one without a twin, unless a differ spec names it. A named flop is asserted
    equal to its twin outside the state that its spec gives. Returns the new text, the
    number of flops asserted and the flops left free.

    Every other flop is also a cut point: the mutated copy's logic reads the original's
    flop in its place, and the assertion compares the two registers. This is sound, because
    the substitution changes nothing in a cycle in which the assertion holds, and the proof
    fails in the first cycle in which it does not. The two copies' logic then merges where
    it is alike, which a SAT solver could not prove equal on its own in the time.
    """
    lines = rtlil.split("\n")
    start = next(i for i, line in enumerate(lines) if line.strip() == "module \\miter")
    end = next(i for i in range(start, len(lines)) if lines[i] == "end")
    flops = flop_cells(lines[start:end])
    added = ["  wire $state_check", "  connect $state_check 1'1"]

    # the start assumptions of pair_state, which must keep comparing the registers
    start_checks = {}
    in_start_check = False
    for number in range(start, end):
        words = lines[number].split()
        if words[:1] == ["cell"]:
            in_start_check = words[1:2] == ["$eq"] and words[2].startswith("$start_compare")
        elif in_start_check and words[:2] == ["connect", "\\B"]:
            start_checks.setdefault(" ".join(words[2:]), []).append(number)
    enables = {}
    for spec in differ_specs:
        flop, allowed = differ_condition(lines[start:end], spec, added)
        enable = f"$state_check_{len(enables)}"
        added += [
            f"  wire {enable}",
            f"  wire {enable}_outside",
            f"  cell $not {enable}_not",
            "    parameter \\A_SIGNED 0",
            "    parameter \\A_WIDTH 1",
            "    parameter \\Y_WIDTH 1",
            f"    connect \\A {allowed}",
            f"    connect \\Y {enable}_outside",
            "  end",
            f"  cell $and {enable}_and",
            "    parameter \\A_SIGNED 0",
            "    parameter \\B_SIGNED 0",
            "    parameter \\A_WIDTH 1",
            "    parameter \\B_WIDTH 1",
            "    parameter \\Y_WIDTH 1",
            f"    connect \\A {enable}_outside",
            "    connect \\B $state_check",
            f"    connect \\Y {enable}",
            "  end",
        ]
        enables[f"\\gold.{flop}"] = enable
    free = []
    terms = []
    declarations = []
    count = 0
    for q, cell in sorted(flops.items()):
        if "\\gold." not in q:
            continue
        twin = flops.get(q.replace("\\gold.", "\\gate."))
        changed = twin is not None and (twin["type"], twin["params"]) != (cell["type"], cell["params"])
        if twin is None or (changed and q not in enables):
            free.append(q.replace("\\gold.", ""))
            continue
        width = next(p.split()[1] for p in cell["params"] if p.startswith("\\WIDTH"))
        twin_q = q.replace("\\gold.", "\\gate.")
        register = twin_q
        if q not in enables:
            # cut point
            register = f"$twin{count}"
            lines[start + twin["line"]] = lines[start + twin["line"]].replace(twin_q, register)
            declarations.append(f"  wire width {width} {register}")
            added.append(f"  connect {twin_q} {q}")
            for number in start_checks.get(twin_q, []):
                lines[number] = f"    connect \\B {register}"
        added += [
            f"  wire $state_equal{count}",
            f"  cell $eq $state_compare{count}",
            "    parameter \\A_SIGNED 0",
            "    parameter \\B_SIGNED 0",
            f"    parameter \\A_WIDTH {width}",
            f"    parameter \\B_WIDTH {width}",
            "    parameter \\Y_WIDTH 1",
            f"    connect \\A {q}",
            f"    connect \\B {register}",
            f"    connect \\Y $state_equal{count}",
            "  end",
        ]
        terms.append((f"$state_equal{count}", enables.pop(q, "$state_check")))
        count += 1
    if enables:
        raise ValueError(f"no flop {' '.join(enables)} in the miter")

    # The output checks join the state checks in one assertion, so that pdr proves one
    # property and does not have to find the state equalities again for every output.
    kept = []
    index = start
    while index < end:
        words = lines[index].split()
        if words[:2] == ["cell", "$check"]:
            close = next(i for i in range(index, end) if lines[i].strip() == "end")
            block = [line.split() for line in lines[index:close]]
            if ["parameter", "\\FLAVOR", '"assert"'] in block:
                ports = {w[1]: w[2] for w in block if w[:1] == ["connect"] and len(w) == 3}
                terms.append((ports["\\A"], ports["\\EN"]))
                while kept and kept[-1].strip().startswith("attribute"):
                    kept.pop()
                index = close + 1
                continue
        kept.append(lines[index])
        index += 1
    conjunction = []
    for number, (value, enable) in enumerate(terms):
        added += [
            f"  wire $term_off{number}",
            f"  wire $term{number}",
            f"  cell $not $term_not{number}",
            "    parameter \\A_SIGNED 0",
            "    parameter \\A_WIDTH 1",
            "    parameter \\Y_WIDTH 1",
            f"    connect \\A {enable}",
            f"    connect \\Y $term_off{number}",
            "  end",
            f"  cell $or $term_or{number}",
            "    parameter \\A_SIGNED 0",
            "    parameter \\B_SIGNED 0",
            "    parameter \\A_WIDTH 1",
            "    parameter \\B_WIDTH 1",
            "    parameter \\Y_WIDTH 1",
            f"    connect \\A {value}",
            f"    connect \\B $term_off{number}",
            f"    connect \\Y $term{number}",
            "  end",
        ]
        conjunction.append(f"$term{number}")
    added += [
        "  wire $all_equal",
        "  cell $reduce_and $all_equal_cell",
        "    parameter \\A_SIGNED 0",
        f"    parameter \\A_WIDTH {len(conjunction)}",
        "    parameter \\Y_WIDTH 1",
        f"    connect \\A {{ {' '.join(reversed(conjunction))} }}",
        "    connect \\Y $all_equal",
        "  end",
        "  cell $assert $all_equal_assert",
        "    connect \\A $all_equal",
        "    connect \\EN 1'1",
        "  end",
    ]
    # a wire comes before the cells that use it
    text = lines[:start] + kept[:1] + declarations + kept[1:] + added + lines[end:]
    return "\n".join(text), count, free


def sby_file(induction=0, merge=False):
    """abc pdr, or k-induction to the given depth where the miter asks for it.

    merge lets the copies share their logic where it reads the same signals, which the cut
    points of equal_state bring about. Flops with an unknown start value are not merged.
    """
    return "\n".join([
        "[tasks]",
        "prove",
        "cover",
        "",
        "[options]",
        "prove: mode prove",
        f"prove: depth {induction}" if induction else "",
        "cover: mode cover",
        "cover: depth 8",
        f"timeout {TIMEOUT}",
        "",
        "[engines]",
        f"prove: {INDUCTION_ENGINE if induction else ENGINE}",
        "cover: smtbmc yices",
        "",
        "[script]",
        "read_rtlil miter.il",
        "prep -top miter",
        "opt_merge -keepdc" if merge else "",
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
    options = [a for a in sys.argv[5:] if a.startswith("--")]
    params = [p for p in sys.argv[5:] if not p.startswith("TOP=") and not p.startswith("--")]
    tops = [p.split("=", 1)[1] for p in sys.argv[5:] if p.startswith("TOP=")]
    module = tops[-1] if tops else Path(unit_file).stem
    wrapper_file = f"dv/formal/{module}.sv" if tops else ""
    strengthen = "--equal-state" in options
    depths = [o.split("=", 1)[1] for o in options if o.startswith("--induction=")]
    differ = [o.split("=", 1)[1] for o in options if o.startswith("--differ-when=")]
    if (strengthen + len(depths) + len(differ) != len(options) or len(depths) > 1 or
            not all(d.isdigit() and int(d) > 0 for d in depths)):
        print(f"unknown or repeated option in: {' '.join(options)}")
        return 2
    strengthen = strengthen or bool(differ)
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
    if strengthen:
        text, checked, free = equal_state(text, differ)
        print(f"{module}: {checked} flops asserted equal to their twins, "
              f"free: {' '.join(free) or 'none'}")
    (out / "miter.il").write_text(text)

    # PROOF
    (out / "miter.sby").write_text(sby_file(int(depths[0]) if depths else 0, strengthen))
    results = {}
    for task in ("prove", "cover"):
        run(["sby", "-f", "miter.sby", task], out, out / f"{task}.log")
        done = re.findall(r"DONE \((\w+), rc=\d+\)", (out / f"{task}.log").read_text())
        results[task] = done[-1] if done else "ERROR"
    where = ", ".join(params + options) if params or options else "full size"
    print(f"{module} at {where}: proof {results['prove']}, reset release cover {results['cover']} "
          f"({paired} flops start equal, {unpaired} without a twin)")
    if results["prove"] == "FAIL":
        log = (out / "prove.log").read_text()
        for name in sorted(set(re.findall(r"Assert failed in miter: .*?same_(\w+)", log))):
            print(f"  output differs: {name}")
    return 0 if results == {"prove": "PASS", "cover": "PASS"} else 1


if __name__ == "__main__":
    sys.exit(main())
