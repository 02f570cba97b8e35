#!/usr/bin/env python3
"""Print the outcome of every proof and cover task; exit 1 unless every task passed."""

import re
import sys
from pathlib import Path

build, source, tasks = Path(sys.argv[1]), Path(sys.argv[2]), sys.argv[3:]

PROPS = {
    "host_input": "ajk_host_input_props.sv",
    "host_output": "ajk_host_output_props.sv",
    "seq": "ajk_seq_props.sv",
}


def labels(unit, kind):
    text = (source / PROPS[unit]).read_text()
    return re.findall(r"^\s*(\w+)\s*:\s*\n\s*" + kind + r" property", text, re.M)


def option(config, name):
    match = re.search(r"^\s*" + name + r"\s+(\S+)", config, re.M)
    return match.group(1) if match else None


failed = 0
for task in tasks:
    unit, name = task.split(".")
    folder = build / task
    status_file = folder / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "NO-STATUS"
    config = (folder / "config.sby").read_text() if (folder / "config.sby").exists() else ""
    log = (folder / "logfile.txt").read_text() if (folder / "logfile.txt").exists() else ""
    mode = option(config, "mode") or "?"
    engine = " ".join(re.findall(r"^\[engines\]\n(.+)$", config, re.M)) or "?"
    if mode == "prove" and "pdr" in engine:
        strength = "full proof (pdr)"
    elif mode == "prove":
        strength = "full proof (k-induction, depth %s)" % (option(config, "depth") or "20")
    elif mode == "bmc":
        strength = "bounded to depth %s" % option(config, "depth")
    else:
        strength = "cover to depth %s" % option(config, "depth")
    ok = status == "PASS"
    failed += not ok
    print("%-26s %-5s %s" % (task, status if ok else "FAIL(%s)" % status, strength))
    if mode == "prove":
        for label in labels(unit, "assert"):
            print("    %-40s %s" % (label, "proved" if ok else "not proved"))
    for line in log.splitlines():
        if re.search(r"summary:.*(failed assertion|unreached cover|reached cover)", line):
            print("    " + line.split("summary:", 1)[1].strip())
        elif re.search(r"(ERROR|TIMEOUT)", line) and "summary" not in line:
            print("    " + line.strip()[:160])

print("formal: %d of %d tasks passed" % (len(tasks) - failed, len(tasks)))
sys.exit(1 if failed else 0)
