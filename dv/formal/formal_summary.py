#!/usr/bin/env python3
"""Print every proof and cover task with the outcome of each property; exit 1 unless all passed."""

import re
import sqlite3
import sys
from pathlib import Path

LOG_LINES = 4
NAMES_SHOWN = 6

build, tasks = Path(sys.argv[1]), sys.argv[2:]


def option(config, name):
    match = re.search(r"^\s*" + name + r"\s+(\S+)", config, re.M)
    return match.group(1) if match else None


def properties(folder):
    database = folder / "status.sqlite"
    if not database.exists():
        return []
    try:
        connection = sqlite3.connect(database)
        rows = connection.execute(
            "select p.hdlname, p.kind, s.status from task_property p "
            "left join task_property_status s on s.task_property = p.id order by p.id, s.id").fetchall()
    except sqlite3.Error as error:
        return [("status.sqlite unreadable (%s)" % error, ("ASSERT", "UNDECIDED"))]
    outcome = {}
    for hdlname, kind, status in rows:
        name = hdlname.split(".")[-1]
        if status or name not in outcome:
            outcome[name] = (kind, status or "UNDECIDED")
    return sorted(outcome.items())


def read_text(path):
    try:
        return path.read_text(errors="replace")
    except OSError:
        return ""


def exit_code(task):
    text = read_text(build / (task + ".done")).split()
    if not text:
        return "none"
    code = text[0]
    if code == "124":
        return "124, wall-clock limit"
    if code.isdigit() and int(code) > 128:
        return "%s, signal %d" % (code, int(code) - 128)
    return code


def resources(task):
    # /usr/bin/time writes user, system and wall seconds and the peak resident set in KB,
    # after a line of its own when the command ended on a signal
    lines = read_text(build / (task + ".time")).strip().splitlines()
    fields = lines[-1].split() if lines else []
    try:
        user, system, wall = (float(value) for value in fields[:3])
    except ValueError:
        return "no time record"
    text = "%.0f s wall, %.0f s CPU" % (wall, user + system)
    if len(fields) > 3 and fields[3].isdigit():
        text += ", %.0f MB peak" % (int(fields[3]) / 1024)
    return text


def log_tail(task):
    # sby's own output first, its log file in the task folder if that is empty
    for path in (build / (task + ".log"), build / task / "logfile.txt"):
        lines = [line.strip() for line in read_text(path).splitlines() if line.strip()]
        if lines:
            tail = [re.sub(r"^SBY\s+[\d:]+\s+\[[^\]]*\]\s*", "", line) for line in lines[-LOG_LINES:]]
            return " | ".join(tail)
    return "no log"


def killed(task):
    # a process that sby saw end on a signal, such as the CPU limit's SIGXCPU or SIGKILL
    found = re.findall(r"\] ([\w.]+): finished \(returncode=-(\d+)\)", read_text(build / (task + ".log")))
    return ", ".join("%s ended on signal %s" % pair for pair in found)


def names(listed, wanted):
    chosen = [name for name, outcome in listed if outcome in wanted]
    text = ", ".join(chosen[:NAMES_SHOWN])
    if len(chosen) > NAMES_SHOWN:
        text += " and %d more" % (len(chosen) - NAMES_SHOWN)
    return text


failures = []
for task in tasks:
    folder = build / task
    status_file = folder / "status"
    status_text = read_text(status_file).split()
    status = status_text[0] if status_text else "NO-STATUS"
    config = read_text(folder / "config.sby")
    mode = option(config, "mode") or "?"
    engines = re.search(r"^\[engines\]\n(?:#.*\n)*(.+)$", config, re.M)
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
    print("%-24s %-8s %s" % (task, status if ok else "FAIL(%s)" % status, strength))
    if not listed:
        print("    no property results")
    for name, outcome in listed:
        print("    %-40s %s" % (name, outcome))
    if ok:
        continue

    failed = names(listed, ("FAIL",))
    undecided = names(listed, ("UNDECIDED", "UNKNOWN", "ERROR"))
    if failed:
        culprit = "failed: " + failed
    elif undecided:
        culprit = "undecided: " + undecided
    elif listed:
        culprit = "every property passed, the task did not"
    else:
        culprit = "no property results"
    signals = killed(task)
    if signals:
        culprit += "; " + signals
    failures.append("formal FAILED %s: status %s, exit %s, %s, %s; log: %s" %
                    (task, status, exit_code(task), resources(task), culprit, log_tail(task)))

print("formal: %d of %d tasks passed" % (len(tasks) - len(failures), len(tasks)))
for line in failures:
    print(line)
sys.exit(1 if failures else 0)
