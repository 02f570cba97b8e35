#!/usr/bin/env python3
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
parser.add_argument("--osd-runs", type=Path)
parser.add_argument("--osd-tests", type=Path)
parser.add_argument("--osd-target", type=float)
parser.add_argument("--osd", nargs="*", help="post-processor runs as BUILD/TEST.SEEDNAME")
parser.add_argument("names", nargs="+", help="runs as BUILD/TEST.SEEDNAME")
args = parser.parse_args()
if args.osd is not None and not args.osd:
    parser.error("--osd names no runs")
if args.osd and (args.osd_runs is None or args.osd_tests is None or args.osd_target is None):
    parser.error("--osd needs --osd-runs, --osd-tests and --osd-target")

problems = []

# RUNS
# The decoder's runs and the post-processor's come from two test lists and folders.
def known_issues(test_list):
    known = {}
    for line in test_list.read_text().splitlines():
        fields = line.split()
        if len(fields) >= 5 and re.match(r"[a-z]", fields[0]):
            known["%s.%s" % (fields[0], fields[1])] = fields[4] == "known"
    return known


data_files = []
run_sets = [(args.runs, args.tests, args.names)]
if args.osd:
    run_sets.append((args.osd_runs, args.osd_tests, args.osd))
for runs, tests, names in run_sets:
    known = known_issues(tests)
    for name in names:
        status_file = runs / (name + ".status")
        status = status_file.read_text().strip() if status_file.exists() else "missing"
        data = runs / (name + ".dat")
        if data.exists():
            data_files.append(data)
        else:
            problems.append("run %s left no coverage data (%s)" % (name, runs / (name + ".log")))
        if status != "pass":
            if known.get(name.split("/")[-1]):
                print("known issue fails: %s" % name)
            else:
                problems.append("run %s: %s (%s)" % (name, status, runs / (name + ".log")))

if not data_files:
    print("coverage: no coverage data")
    sys.exit(1)

# Every line of a data file is its header or one point.
POINT = re.compile(r"C '(.*)' (\d+)$")
for data in data_files:
    for number, record in enumerate(data.read_text(errors="replace").splitlines(), 1):
        if record.startswith("# SystemC::Coverage") or POINT.match(record):
            continue
        problems.append("%s line %d not parsed" % (data, number))

# MERGE
merged = args.out / "merged.dat"
info = args.out / "merged.info"
for command in (["verilator_coverage", "--write", str(merged)] + [str(d) for d in data_files],
                ["verilator_coverage", "--write-info", str(info), str(merged)]):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        print("coverage: %s failed" % command[0])
        sys.exit(1)


# EXCLUSIONS
# An RTL line: file | text of exactly one source line | reason. A line that opens a function or
# a "default: begin" block excludes the whole block. Text that recurs in a file is written
# "ANCHOR >> TEXT": the first line holding TEXT after the one line that holds ANCHOR. Text
# written "else of TEXT" excludes only the else arms of the branches on that line, and leaves
# the line and its other arms counted. A covergroup bin: bin | group.point.bin | reason. Lines
# starting with # are comments.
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
excluded_arms = defaultdict(set)
excluded_bins = {}
for number, line in enumerate(args.exclude.read_text().splitlines(), 1):
    if not line.strip() or line.lstrip().startswith("#"):
        continue
    fields = [field.strip() for field in line.split("|")]
    if len(fields) != 3 or not all(fields):
        problems.append("exclusion line %d is not 'file | text | reason'" % number)
        continue
    path, text, reason = fields
    if path == "bin":
        excluded_bins[text] = reason
        continue
    source = Path(path)
    if not source.exists():
        problems.append("exclusion line %d names a missing file %s" % (number, path))
        continue
    code = source.read_text().splitlines()
    else_only = text.startswith("else of ")
    if else_only:
        text = text[len("else of "):]
    anchor, _, target = text.rpartition(" >> ")
    hits = [index for index, content in enumerate(code, 1) if (anchor or target) in content]
    if len(hits) != 1:
        problems.append("exclusion line %d matches %d lines of %s" % (number, len(hits), path))
        continue
    if anchor:
        hits = [index for index in range(hits[0] + 1, len(code) + 1) if target in code[index - 1]][:1]
        if not hits:
            problems.append("exclusion line %d: no %s after its anchor in %s" % (number, target, path))
            continue
    if else_only:
        excluded_arms[path].add(hits[0])
    else:
        excluded[path].update(range(hits[0], block_end(code, hits[0]) + 1))

# LINES
# The builds and instances of a module share its source lines, so a line counts as hit when any
# of them reaches it.
INFO_SKIP = ("TN:", "FN:", "FNDA:", "FNF:", "FNH:", "LF:", "LH:", "BRF:", "BRH:", "BRDA:")
lines = defaultdict(dict)
current = None
inside = False
for number, record in enumerate(info.read_text().splitlines(), 1):
    if record.startswith("SF:"):
        match = re.search(r"(rtl/[^/]+\.v)$", record[3:])
        current = match.group(1) if match else None
        inside = True
        continue
    if record == "end_of_record":
        inside = False
        continue
    if record.startswith(INFO_SKIP) and (inside or record.startswith("TN:")):
        continue
    fields = record[3:].split(",")
    if not inside or not record.startswith("DA:") or len(fields) < 2 or \
            not fields[0].isdigit() or not fields[1].isdigit():
        problems.append("%s line %d not parsed: %s" % (info, number, record[:60]))
        continue
    if current is None:
        continue
    source_line, count = int(fields[0]), int(fields[1])
    if source_line not in excluded[current]:
        lines[current][source_line] = max(lines[current].get(source_line, 0), count)
    elif count > 0:
        problems.append("excluded line %s:%d was reached" % (current, source_line))


def point_keys(record):
    match = POINT.match(record)
    if not match:
        return None, 0
    keys = dict(field.split("\x02", 1) for field in match.group(1).split("\x01")[1:]
                if "\x02" in field)
    return keys, int(match.group(2))


# BRANCHES
# Every block and arm point of the line and branch pages is a branch, as in the LCOV report. A
# point is its file, line, column, kind and arm, whichever build or instance reached it.
branches = defaultdict(dict)
for record in merged.read_text(errors="replace").splitlines():
    keys, count = point_keys(record)
    if keys is None or not keys.get("page", "").startswith(("v_line/", "v_branch/")):
        continue
    match = re.search(r"(rtl/[^/]+\.v)$", keys.get("f", ""))
    if not match or not keys.get("l", "").isdigit():
        continue
    path, source_line = match.group(1), int(keys["l"])
    if source_line in excluded[path]:
        continue
    if source_line in excluded_arms[path] and keys.get("o") == "cond_else":
        if count > 0:
            problems.append("excluded else arm %s:%d was reached" % (path, source_line))
        continue
    key = (source_line, keys.get("n", ""), keys.get("t", ""), keys.get("o", ""))
    branches[path][key] = max(branches[path].get(key, 0), count)

# The post-processor's files are judged apart, against their own target. Modules that both
# blocks instantiate stay with the decoder's files and count the runs of both.
rtl_files = sorted(str(path) for path in Path("rtl").glob("*.v"))
osd_files = [path for path in rtl_files if Path(path).name.startswith("ajk_osd_")]
decoder_files = [path for path in rtl_files if path not in osd_files]
groups = [("decoder", decoder_files, args.target)]
if args.osd:
    groups.append(("post-processor", osd_files, args.osd_target))
notes = ["%s holds no coverage points" % path for _, files, _ in groups for path in files
         if path not in lines and path not in excluded]


def ratio(table):
    total = len(table)
    hit = sum(1 for count in table.values() if count > 0)
    return hit, total, (100.0 * hit / total if total else 100.0)


def table(title, files, target):
    print("\n%s RTL lines and branches, merged over %d runs" % (title, len(data_files)))
    print("%-28s %18s %18s" % ("file", "lines", "branches"))
    sums = [0, 0, 0, 0]
    for path in files:
        line_hit, line_total, line_pct = ratio(lines[path])
        branch_hit, branch_total, branch_pct = ratio(branches[path])
        sums = [sums[0] + line_hit, sums[1] + line_total, sums[2] + branch_hit, sums[3] + branch_total]
        flag = "" if min(line_pct, branch_pct) >= target else "  below %g%%" % target
        print("%-28s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%%%s" % (
            path, line_hit, line_total, line_pct, branch_hit, branch_total, branch_pct, flag))
    line_pct = 100.0 * sums[0] / sums[1] if sums[1] else 0.0
    branch_pct = 100.0 * sums[2] / sums[3] if sums[3] else 0.0
    print("%-28s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%%" % (
        "total", sums[0], sums[1], line_pct, sums[2], sums[3], branch_pct))
    return line_pct, branch_pct


totals = [(title, target) + table(title, files, target) for title, files, target in groups]

print("\nuncovered lines (first 12 a file):")
for path in rtl_files:
    missed = sorted(number for number, count in lines[path].items() if count == 0)
    missed_branches = sorted({key[0] for key, count in branches[path].items() if count == 0})
    if missed or missed_branches:
        print("  %s: lines %s; branches at %s" % (
            path, ",".join(map(str, missed[:12])) or "-", ",".join(map(str, missed_branches[:12])) or "-"))

for note in notes:
    print("note: " + note)

# POINTS OF THE MERGED DATA
cover_properties = defaultdict(int)
bins = defaultdict(int)
for record in merged.read_text(errors="replace").splitlines():
    keys, count = point_keys(record)
    if keys is None:
        continue
    page = keys.get("page", "")
    if page.startswith("v_user"):
        name = "%s:%s" % (keys.get("f", "?"), keys.get("l", "?"))
        cover_properties[name] = max(cover_properties[name], count)
    elif page.startswith("v_covergroup"):
        if keys.get("bin_type") in ("illegal", "ignore"):
            continue
        name = re.sub(r"^__vlAnonCG_", "", keys.get("h", "?"))
        bins[name] += count

# Cover properties of the checkers are reported, and the test plan does not rely on them.
unhit = sorted(name for name, count in cover_properties.items() if count == 0)
print("\ncover properties of the checkers: %d of %d hit" % (
    len(cover_properties) - len(unhit), len(cover_properties)))
for name in unhit:
    print("  never hit: %s" % name)

# COVERGROUP BINS
if not bins:
    problems.append("the merged data holds no covergroup bins")
if args.osd and not any(name.startswith("cg_osd_") for name in bins):
    problems.append("the post-processor's runs left no covergroup bins")
print("\ncovergroup bins of the test plan:")
for name in sorted(bins):
    note = ""
    if bins[name] == 0 and name in excluded_bins:
        note = "  excluded: " + excluded_bins[name]
    elif bins[name] == 0:
        note = "  NOT HIT"
        problems.append("bin %s is never hit and has no exclusion" % name)
    elif name in excluded_bins:
        problems.append("excluded bin %s was hit %d times" % (name, bins[name]))
    print("  %-52s %8d%s" % (name, bins[name], note))
for name in sorted(set(excluded_bins) - set(bins)):
    problems.append("exclusion names bin %s, which no covergroup has" % name)
bins_hit = sum(1 for count in bins.values() if count > 0)
print("covergroup bins: %d of %d hit, %d excluded" % (
    bins_hit, len(bins), sum(1 for name in bins if bins[name] == 0 and name in excluded_bins)))

for problem in problems:
    print("coverage: " + problem)
below = ["%s lines %.1f%%, branches %.1f%% (target %g%%)" % (title, line_pct, branch_pct, target)
         for title, target, line_pct, branch_pct in totals
         if line_pct < target or branch_pct < target]
if below:
    print("coverage: below target: " + "; ".join(below))
    sys.exit(1)
if problems:
    sys.exit(1)
print("coverage: " + "; ".join(
    "%s lines %.1f%% and branches %.1f%% meet the %g%% target" % (title, line_pct, branch_pct, target)
    for title, target, line_pct, branch_pct in totals) + ", every bin hit or excluded")
