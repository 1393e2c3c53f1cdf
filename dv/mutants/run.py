#!/usr/bin/env python3
# ============================================================================
# run.py : applies each mutant to a copy and runs its test
# ============================================================================

import argparse
import csv
import os
import shutil
import sys
import threading
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..'))
import run_tests  # noqa: E402


# Mutant id and reason of each row of a waiver or equivalence table
def read_reasons(path):
    with open(path) as handle:
        return {row[0]: row[1] for row in csv.reader(handle, delimiter='\t')
                if row and not row[0].startswith('#')}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--table', default='dv/mutants/mutants.tsv')
    parser.add_argument('--waivers', default='dv/mutants/waivers.tsv')
    parser.add_argument('--equivalent', default='dv/mutants/equivalent.tsv')
    parser.add_argument('--units', nargs='+', required=True)
    parser.add_argument('--dpi', required=True)
    parser.add_argument('--out', default='build/mutants')
    parser.add_argument('--jobs', type=int, default=os.cpu_count())
    options = parser.parse_args()

    check_template = os.environ.get('SIM_CHECK_CMD')
    if not check_template:
        sys.exit('SIM_CHECK_CMD is not set')
    root = os.getcwd()
    waived = read_reasons(options.waivers) if os.path.exists(options.waivers) else {}
    if len(waived) > 2:
        sys.exit('more than two waived mutants')

    # Survivors proved equal to the design, each by its own proof job under
    # formal/equiv, which make equiv-mutants runs
    equivalent = read_reasons(options.equivalent)
    for mutant in equivalent:
        if not os.path.exists(os.path.join('formal', 'equiv', mutant + '.eqy')):
            sys.exit(f'{mutant}: listed as equivalent without a proof job')
    if set(equivalent) & set(waived):
        sys.exit('a mutant is both waived and listed as equivalent')

    with open(options.table) as handle:
        lines = [line for line in handle if not line.startswith('#')]
        rows = [r for r in csv.DictReader(lines, delimiter='\t') if r['unit'] in options.units]
    if not rows:
        sys.exit('no mutants for the given units')

    def find_test(name):
        for dirpath, _, files in os.walk(os.path.join(root, 'dv')):
            if 'tests.list' in files:
                with open(os.path.join(dirpath, 'tests.list')) as handle:
                    for line in handle:
                        words = line.split()
                        if words and words[0] == name:
                            return words
        return None

    def run_mutant(row):
        work = os.path.join(root, options.out, row['id'])
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(os.path.join(root, 'rtl'), os.path.join(work, 'rtl'))
        os.symlink(os.path.join(root, 'dv'), os.path.join(work, 'dv'))
        os.symlink(os.path.join(root, 'doc'), os.path.join(work, 'doc'))
        target = os.path.join(work, row['file'])
        with open(target) as handle:
            lines = handle.read().split('\n')

        # Edits above a drawn line move it: take the exact text nearest its
        # recorded line number
        recorded = int(row['line']) - 1
        matches = [i for i, text in enumerate(lines) if text.strip() == row['old']]
        if not matches:
            return row, 'LINE GONE', 0.0
        index = min(matches, key=lambda i: abs(i - recorded))
        lines[index] = lines[index].replace(row['old'], row['new'])
        with open(target, 'w') as handle:
            handle.write('\n'.join(lines))

        test_line = find_test(row['test'])
        if test_line is None:
            return row, 'NO TEST', 0.0
        check = check_template.format(files=test_line[1], top=test_line[2])
        code, check_cpu = run_tests.run_logged(check, os.path.join(work, 'check.log'), cwd=work,
                                               sim=True)
        if code != 0:
            return row, 'NO BUILD', check_cpu

        log_path = os.path.join(work, 'run.log')
        code, cpu = run_tests.run_logged(
            [sys.executable, os.path.join(root, 'dv/run_tests.py'), '--lists', 'dv/**/tests.list',
             '--only', f'^{row["test"]}$', '--dpi', os.path.join(root, options.dpi),
             '--out', os.path.join(work, 'tests'), '--known', os.devnull, '--jobs', '1'],
            log_path, cwd=work)
        cpu += check_cpu
        with open(log_path, errors='replace') as log:
            timed_out = 'wall-clock limit' in log.read()
        if code != 0 and not timed_out:
            return row, 'KILLED', cpu
        if row['id'] in waived:
            return row, 'WAIVED', cpu
        if row['id'] in equivalent:
            return row, 'EQUIVALENT', cpu
        return row, 'SURVIVED' if not timed_out else 'SURVIVED (wall-clock limit, no kill)', cpu

    # Longest first, by the last run of each mutant or else its test
    record_path = os.path.join(root, options.out, 'cpu.json')
    mutant_costs = run_tests.Costs('mutant', record_path)
    test_costs = run_tests.Costs('simulator', None)

    def cost(row):
        return mutant_costs.known.get(row['id'], test_costs.known.get(row['test'], 0.0))

    lock = threading.Lock()
    verdicts = {}
    cpu = {}

    def job(row):
        row, verdict, seconds = run_mutant(row)
        with lock:
            verdicts[row['id']] = verdict
            cpu[row['id']] = seconds
            run_tests.write_record(record_path, row['id'], seconds)
            print(f'{row["id"]}  {verdict:10s}  {row["file"]}:{row["line"]}  {row["test"]}  '
                  f'{seconds:.1f} s cpu', flush=True)

    os.makedirs(os.path.join(root, options.out), exist_ok=True)
    scheduler = run_tests.Scheduler(options.jobs, os.path.join(root, options.out))
    for row in rows:
        scheduler.submit(cost(row), lambda r=row: job(r), run_tests.SIM_SLOTS)
    start = time.monotonic()
    scheduler.run()
    wall = time.monotonic() - start

    killed = survived = broken = proved = waived_count = 0
    for verdict in verdicts.values():
        if verdict == 'KILLED':
            killed += 1
        elif verdict.startswith('SURVIVED'):
            survived += 1
        elif verdict == 'EQUIVALENT':
            proved += 1
        elif verdict == 'WAIVED':
            waived_count += 1
        else:
            broken += 1

    quiet = run_tests.estimate_wall([(cost(row), (row['id'], run_tests.SIM_SLOTS, cpu[row['id']], []))
                                     for row in rows])
    print(f'mutant run: {len(rows)} mutants on {options.jobs} jobs in {wall:.0f} s wall time, '
          f'{sum(cpu.values()):.0f} s of processor time')
    print(f'estimated wall time on {run_tests.QUIET_CORES} quiet cores: {quiet:.0f} s')
    print(f'mutants: {killed} killed, {proved} proved equivalent, {waived_count} waived, '
          f'{survived} survived, {broken} not run')
    return 1 if survived or broken else 0


if __name__ == '__main__':
    sys.exit(main())
