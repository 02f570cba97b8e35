#!/usr/bin/env python3
"""Merge the coverage of every run and print RTL line and branch figures against the target."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

parser = argparse.ArgumentParser()
parser.add_argument("--runs", type=Path, required=True)
parser.add_argument("--tests", type=Path, required=True)
parser.add_argument("--exclude", type=Path, required=True)
parser.add_argument("--target", type=float, required=True)
parser.add_argument("--out", type=Path, required=True)
parser.add_argument("names", nargs="+")
args = parser.parse_args()

problems = []

# RUNS
known = {}
for line in args.tests.read_text().splitlines():
    fields = line.split()
    if len(fields) >= 5 and re.match(r"[a-z]", fields[0]):
        known["%s.%s" % (fields[0], fields[1])] = fields[4] == "known"

data_files = []
for name in args.names:
    status_file = args.runs / (name + ".status")
    status = status_file.read_text().strip() if status_file.exists() else "missing"
    data = args.runs / (name + ".dat")
    if data.exists():
        data_files.append(str(data))
    else:
        problems.append("run %s left no coverage data (%s)" % (name, args.runs / (name + ".log")))
    if status != "pass":
        if known.get(name):
            print("known issue fails: %s" % name)
        else:
            problems.append("run %s: %s (%s)" % (name, status, args.runs / (name + ".log")))

if not data_files:
    print("coverage: no coverage data")
    sys.exit(1)

# MERGE
merged = args.out / "merged.dat"
info = args.out / "merged.info"
for command in (["verilator_coverage", "--write", str(merged)] + data_files,
                ["verilator_coverage", "--write-info", str(info), str(merged)]):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        print("coverage: %s failed" % command[0])
        sys.exit(1)

# EXCLUSIONS
# Each line: file | text of exactly one source line | reason. A line that opens a function or a
# "default: begin" block excludes the whole block.
def block_end(code, start):
    opener = code[start - 1]
    if re.match(r"\s*function\b", opener):
        for index in range(start, len(code) + 1):
            if re.match(r"\s*endfunction\b", code[index - 1]):
                return index
    if re.search(r"\bdefault\s*:\s*begin\b", opener):
        depth = 0
        for index in range(start, len(code) + 1):
            depth += len(re.findall(r"\bbegin\b", code[index - 1]))
            depth -= len(re.findall(r"\bend\b", code[index - 1]))
            if depth == 0:
                return index
    return start


excluded = defaultdict(set)
for number, line in enumerate(args.exclude.read_text().splitlines(), 1):
    if not line.strip():
        continue
    fields = [field.strip() for field in line.split("|")]
    if len(fields) != 3 or not all(fields):
        problems.append("exclusion line %d is not 'file | text | reason'" % number)
        continue
    path, text, _ = fields
    source = Path(path)
    if not source.exists():
        problems.append("exclusion line %d names a missing file %s" % (number, path))
        continue
    code = source.read_text().splitlines()
    hits = [index for index, content in enumerate(code, 1) if text in content]
    if len(hits) != 1:
        problems.append("exclusion line %d matches %d lines of %s" % (number, len(hits), path))
        continue
    excluded[path].update(range(hits[0], block_end(code, hits[0]) + 1))

# FIGURES
lines = defaultdict(dict)
branches = defaultdict(dict)
current = None
for record in info.read_text().splitlines():
    if record.startswith("SF:"):
        current = record[3:]
        match = re.search(r"(rtl/[^/]+\.v)$", current)
        current = match.group(1) if match else None
    elif current is None:
        continue
    elif record.startswith("DA:"):
        number, count = record[3:].split(",")[:2]
        number = int(number)
        if number not in excluded[current]:
            lines[current][number] = max(lines[current].get(number, 0), int(count))
        elif int(count) > 0:
            problems.append("excluded line %s:%d was reached" % (current, number))
    elif record.startswith("BRDA:"):
        number, block, branch, count = record[5:].split(",")
        number = int(number)
        if number not in excluded[current]:
            key = (number, block, branch)
            hit = 0 if count == "-" else int(count)
            branches[current][key] = max(branches[current].get(key, 0), hit)

rtl_files = sorted(str(path) for path in Path("rtl").glob("*.v"))
notes = ["%s holds no coverage points" % path for path in rtl_files
         if path not in lines and path not in excluded]


def ratio(table):
    total = len(table)
    hit = sum(1 for count in table.values() if count > 0)
    return hit, total, (100.0 * hit / total if total else 100.0)


print("%-28s %18s %18s" % ("file", "lines", "branches"))
sums = [0, 0, 0, 0]
for path in rtl_files:
    line_hit, line_total, line_pct = ratio(lines[path])
    branch_hit, branch_total, branch_pct = ratio(branches[path])
    sums = [sums[0] + line_hit, sums[1] + line_total, sums[2] + branch_hit, sums[3] + branch_total]
    flag = "" if min(line_pct, branch_pct) >= args.target else "  below %g%%" % args.target
    print("%-28s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%%%s" % (
        path, line_hit, line_total, line_pct, branch_hit, branch_total, branch_pct, flag))

line_pct = 100.0 * sums[0] / sums[1] if sums[1] else 0.0
branch_pct = 100.0 * sums[2] / sums[3] if sums[3] else 0.0
print("%-28s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%%" % (
    "total", sums[0], sums[1], line_pct, sums[2], sums[3], branch_pct))

# WORST AREAS
print("\nuncovered lines (first 12 a file):")
for path in rtl_files:
    missed = sorted(number for number, count in lines[path].items() if count == 0)
    missed_branches = sorted({key[0] for key, count in branches[path].items() if count == 0})
    if missed or missed_branches:
        print("  %s: lines %s; branches at %s" % (
            path, ",".join(map(str, missed[:12])) or "-", ",".join(map(str, missed_branches[:12])) or "-"))

for note in notes:
    print("note: " + note)

# COVER POINTS
# Cover properties of the checkers arrive as user points of the merged data.
points = defaultdict(int)
for record in merged.read_text().splitlines():
    if "v_user" not in record:
        continue
    match = re.match(r"C '(.*)' (\d+)$", record)
    if not match:
        continue
    keys = dict(field.split("\x02", 1) for field in match.group(1).split("\x01")[1:] if "\x02" in field)
    name = "%s:%s" % (keys.get("f", "?"), keys.get("l", "?"))
    points[name] = max(points[name], int(match.group(2)))
unhit = sorted(name for name, count in points.items() if count == 0)
print("\ncover points of the checkers: %d of %d hit" % (len(points) - len(unhit), len(points)))
for name in unhit:
    print("  never hit: %s" % name)

for problem in problems:
    print("coverage: " + problem)
if line_pct < args.target or branch_pct < args.target:
    print("coverage: below the %g%% target (lines %.1f%%, branches %.1f%%)" % (
        args.target, line_pct, branch_pct))
    sys.exit(1)
if problems:
    sys.exit(1)
print("coverage: lines %.1f%% and branches %.1f%% meet the %g%% target" % (
    line_pct, branch_pct, args.target))
