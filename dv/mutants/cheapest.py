#!/usr/bin/env python3
"""Finds, for mutant rows, the run of the test lists that kills each for the least CPU time.

Usage: cheapest.py search BASELINES WORK [ID ...]
       cheapest.py table WORK > dv/mutants/cheapest.tsv

BASELINES is the build folder of a clean `make test` run (its test/ and osd_test/ folders hold
the CPU time of every run). When it also holds a `make mutants` run (mutants/), a row's kill
there is the first bound of its search. Rows of mutants.tsv are applied as run.sh applies them,
and every run is appended to WORK/runs.jsonl, from which the table is written.
"""
import json
import os
import re
import shutil
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..', '..'))
TABLE = os.path.join(ROOT, 'dv', 'mutants', 'mutants.tsv')

# candidates: the cheapest run of each test, in order of its clean CPU time, at most this many
CANDIDATES = int(os.environ.get('CHEAPEST_CANDIDATES', '14'))
# CPU limit of a run while no kill is known
FIRST_LIMIT = {False: 200, True: 60}

lock = threading.Lock()


def read_rows():
    rows = {}
    with open(TABLE) as table:
        for line in table:
            fields = line.rstrip('\n').split('\t')
            if fields[0] != 'id':
                rows[fields[0]] = fields
    return rows


def is_osd(row):
    return row[5].split(':')[-1].startswith('osd')


def cpu_of(path):
    try:
        user, system = open(path).read().split('\n')[-2].split()[:2]
        return float(user) + float(system)
    except (OSError, ValueError, IndexError):
        return None


# CANDIDATE RUNS: every row of the block's test list on every build it names, with its clean CPU
def listed_runs(osd):
    if osd:
        listing, every = 'dv/osd/tests.list', ['osd', 'osd_small']
    else:
        listing, every = 'dv/tests/tests.list', ['default', 'no_cluster', 'no_soft']
    runs = []
    with open(os.path.join(ROOT, listing)) as rows:
        for line in rows:
            fields = line.split()
            if len(fields) < 5 or not fields[0][0].islower() or fields[4] != '-':
                continue
            for build in every if fields[3] == 'all' else fields[3].split(','):
                runs.append((None, fields[0], fields[1], fields[2], build))
    return runs


def candidates(baselines, osd):
    folder = 'osd_test' if osd else 'test'
    runs = []
    for _, test, seed_name, seed, build in listed_runs(osd):
        clean = cpu_of(f'{baselines}/{folder}/{build}/{test}.{seed_name}.time')
        if clean is not None:
            runs.append((clean, test, seed_name, seed, build))
    runs.sort()
    # CHEAPEST_TESTS names the tests to try instead, on each of their runs
    named = os.environ.get('CHEAPEST_TESTS', '').split()
    if named:
        return [run for run in runs if run[1] in named][:CANDIDATES]
    tests, picked = set(), []
    for run in runs:
        if run[1] not in tests:
            tests.add(run[1])
            picked.append(run)
    return picked[:CANDIDATES]


def prepare(folder, row):
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    shutil.copytree(os.path.join(ROOT, 'rtl'), os.path.join(folder, 'rtl'))
    for name in ('dv', 'tools', 'Makefile'):
        os.symlink(os.path.join(ROOT, name), os.path.join(folder, name))
    path = os.path.join(folder, row[1])
    lines = open(path).read().split('\n')
    number = int(row[2]) - 1
    if lines[number] != row[3]:
        hits = [index for index, line in enumerate(lines) if line == row[3]]
        if len(hits) != 1:
            return False
        number = hits[0]
    lines[number] = row[4]
    open(path, 'w').write('\n'.join(lines))
    return True


# One run under a CPU limit. A run cut by the limit, a wall-clock time-out or a build error is
# no kill.
def simulate(folder, osd, test, seed, build, limit, name):
    target = 'osd-run' if osd else 'dv-run'
    build_var = 'OSD_BUILD' if osd else 'DV_BUILD'
    command = ['make', '--no-print-directory', target, f'TEST={test}', f'SEED={seed}',
               f'{build_var}={build}', f'BUILD=out_{name}']
    time_file = os.path.join(folder, f'{name}.time')
    log_file = os.path.join(folder, f'{name}.log')
    with open(log_file, 'w') as log:
        status = subprocess.call(
            ['/usr/bin/time', '-f', '%U %S %e', '-o', time_file, 'bash', '-c',
             f'ulimit -t {int(limit) + 1}; exec timeout 900 "$@"', 'run'] + command,
            cwd=folder, stdout=log, stderr=subprocess.STDOUT)
    cpu = cpu_of(time_file) or 0.0
    text = open(log_file, errors='replace').read()
    shutil.rmtree(os.path.join(folder, f'out_{name}'), ignore_errors=True)
    if status == 124:
        return 'timed out', cpu
    if re.search(r'Error (137|152)', text):
        return 'cut', cpu
    if not re.search(rf'^TEST {test}, (cluster engine|MAX_ROWS)', text, re.M):
        return 'not built', cpu
    if status == 0 and re.search(rf'^TEST PASSED {test}$', text, re.M):
        return 'survived', cpu
    if status != 0 and re.search(r'TEST FAILED|ERROR', text):
        return 'killed', cpu
    return 'no verdict', cpu


def log_run(work, record):
    with lock:
        with open(os.path.join(work, 'runs.jsonl'), 'a') as log:
            log.write(json.dumps(record) + '\n')


# The row's kill in an earlier `make mutants` run, on the test that its row named then
def earlier_kill(baselines, ident, row):
    earlier = os.path.join(baselines, 'mutants', ident)
    cpu = cpu_of(os.path.join(earlier, 'sim.time'))
    if cpu is None or open(os.path.join(earlier, 'sim.status')).read().strip() in ('0', '124'):
        return None
    named, _, build = row[5].partition(':')
    test, _, seed_name = named.partition('.')
    build = build or 'default'
    if not seed_name:
        seed_name = next(run[2] for run in listed_runs(is_osd(row)) if run[1] == test and run[4] == build)
    return dict(id=ident, test=test, seedname=seed_name, seed='-', build=build,
                clean=None, verdict='killed', cpu=round(cpu, 2), earlier=True)


# A candidate runs only while its clean run is cheaper than the best kill so far, and is cut
# at that kill's CPU time.
def search(baselines, work, ident, row):
    osd = is_osd(row)
    folder = os.path.join(work, ident)
    if not prepare(folder, row):
        return
    best = None
    record = earlier_kill(baselines, ident, row)
    if record:
        best = record['cpu']
        log_run(work, record)
    for clean, test, seed_name, seed, build in candidates(baselines, osd):
        if best is not None and clean > best:
            break
        limit = FIRST_LIMIT[osd] if best is None else best + 1
        name = f'{test}.{seed_name}.{build}'
        verdict, cpu = simulate(folder, osd, test, seed, build, limit, name)
        log_run(work, dict(id=ident, test=test, seedname=seed_name, seed=seed, build=build,
                           clean=clean, verdict=verdict, cpu=round(cpu, 2)))
        if verdict == 'killed' and (best is None or cpu < best):
            best = cpu


def table(work):
    runs = {}
    with open(os.path.join(work, 'runs.jsonl')) as log:
        for line in log:
            record = json.loads(line)
            runs.setdefault(record['id'], []).append(record)
    print('# Generated by dv/mutants/cheapest.py from its runs. Columns: row, cheapest killing run '
          '(test.seedname:build) that the test lists still hold, its CPU seconds, where it was run (a '
          'search run, or the make mutants run that bounded the search), candidate runs tried, of them '
          'killing.')
    print('id\tkilled_by\tcpu_s\tfrom\ttried\tkilling')
    listed = {(run[1], run[2], run[4]) for osd in (False, True) for run in listed_runs(osd)}
    for ident in sorted(runs):
        tried = [record for record in runs[ident] if not record.get('earlier')]
        kills = [record for record in runs[ident] if record['verdict'] == 'killed' and
                 (record['test'], record['seedname'], record['build']) in listed]
        if kills:
            best = min(kills, key=lambda record: record['cpu'])
            name = f"{best['test']}.{best['seedname']}:{best['build']}"
            cpu = f"{best['cpu']:.1f}"
            source = 'make mutants' if best.get('earlier') else 'search'
        else:
            name, cpu, source = '-', '-', '-'
        killing = sum(1 for record in tried if record['verdict'] == 'killed')
        print(f"{ident}\t{name}\t{cpu}\t{source}\t{len(tried)}\t{killing}")


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == 'table':
        table(sys.argv[2])
        return
    if len(sys.argv) < 4 or sys.argv[1] != 'search':
        sys.exit(__doc__)
    baselines, work = os.path.abspath(sys.argv[2]), os.path.abspath(sys.argv[3])
    os.makedirs(work, exist_ok=True)
    rows = read_rows()
    idents = sys.argv[4:] or sorted(rows)
    with ThreadPoolExecutor(int(os.environ.get('CHEAPEST_JOBS', os.cpu_count()))) as pool:
        for ident in idents:
            pool.submit(search, baselines, work, ident, rows[ident])


if __name__ == '__main__':
    main()
