#!/usr/bin/env python3
"""Print every proof and cover task with the outcome of each property; exit 1 unless all passed."""

import re
import sqlite3
import sys
from pathlib import Path

build, tasks = Path(sys.argv[1]), sys.argv[2:]


def option(config, name):
    match = re.search(r"^\s*" + name + r"\s+(\S+)", config, re.M)
    return match.group(1) if match else None


def properties(folder):
    database = folder / "status.sqlite"
    if not database.exists():
        return []
    connection = sqlite3.connect(database)
    rows = connection.execute(
        "select p.hdlname, p.kind, s.status from task_property p "
        "left join task_property_status s on s.task_property = p.id order by p.id, s.id")
    outcome = {}
    for hdlname, kind, status in rows:
        name = hdlname.split(".")[-1]
        if status or name not in outcome:
            outcome[name] = (kind, status or "UNDECIDED")
    return sorted(outcome.items())


failed = 0
for task in tasks:
    folder = build / task
    status_file = folder / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "NO-STATUS"
    config = (folder / "config.sby").read_text() if (folder / "config.sby").exists() else ""
    mode = option(config, "mode") or "?"
    engines = re.search(r"^\[engines\]\n(.+)$", config, re.M)
    engine = engines.group(1) if engines else "?"
    if mode == "prove" and "pdr" in engine:
        strength = "full proof (pdr)"
    elif mode == "prove":
        strength = "full proof (k-induction, depth %s)" % (option(config, "depth") or "20")
    elif mode == "bmc":
        strength = "bounded to depth %s" % option(config, "depth")
    else:
        strength = "cover to depth %s" % option(config, "depth")
    wanted = "COVER" if mode == "cover" else "ASSERT"
    listed = [(name, outcome) for name, (kind, outcome) in properties(folder) if kind == wanted]
    ok = status == "PASS" and bool(listed) and all(outcome == "PASS" for _, outcome in listed)
    failed += not ok
    print("%-24s %-8s %s" % (task, status if ok else "FAIL(%s)" % status, strength))
    if not listed:
        print("    no property results")
    for name, outcome in listed:
        print("    %-40s %s" % (name, outcome))

print("formal: %d of %d tasks passed" % (len(tasks) - failed, len(tasks)))
sys.exit(1 if failed else 0)
