#!/usr/bin/env python3
# ============================================================================
# mutant_equiv.py : proves waived mutants equivalent to the design
# ============================================================================

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time


def read_row(table, mutant):
    with open(table) as handle:
        lines = [line for line in handle if not line.startswith('#')]
    for row in csv.DictReader(lines, delimiter='\t'):
        if row['id'] == mutant:
            return row
    sys.exit(f'{mutant} is not in {table}')


def apply(row, path):
    # Same rule as the mutant runs: the exact text nearest the recorded line
    with open(path) as handle:
        lines = handle.read().split('\n')
    matches = [i for i, text in enumerate(lines) if text.strip() == row['old']]
    if not matches:
        return False
    index = min(matches, key=lambda i: abs(i - (int(row['line']) - 1)))
    lines[index] = lines[index].replace(row['old'], row['new'])
    with open(path, 'w') as handle:
        handle.write('\n'.join(lines))
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('mutants', nargs='+')
    parser.add_argument('--table', default='dv/mutants/mutants.tsv')
    parser.add_argument('--out', default='build/equiv')
    parser.add_argument('--jobs', type=int, default=2)
    options = parser.parse_args()

    failed = 0
    for mutant in options.mutants:
        row = read_row(options.table, mutant)
        work = os.path.abspath(os.path.join(options.out, mutant))
        shutil.rmtree(work, ignore_errors=True)
        for side in ('gold', 'gate'):
            shutil.copytree('rtl', os.path.join(work, side))
        shutil.copy(os.path.join('formal', 'equiv', mutant + '.eqy'), work)
        log_path = os.path.join(work, mutant + '.log')

        start = time.monotonic()
        if not apply(row, os.path.join(work, 'gate', os.path.basename(row['file']))):
            verdict = 'FAIL (line gone)'
        else:
            with open(log_path, 'w') as log:
                code = subprocess.run(['eqy', '-f', '-j', str(options.jobs), mutant + '.eqy'],
                                      cwd=work, stdout=log, stderr=subprocess.STDOUT).returncode
            with open(log_path, errors='replace') as log:
                text = log.read()
            proved = re.search(r'Successfully proved designs equivalent', text)
            verdict = 'PROVED' if code == 0 and proved else f'NOT PROVED (exit {code})'
        if verdict != 'PROVED':
            failed += 1
        print(f'{mutant}  {verdict:18s} {time.monotonic() - start:6.1f} s  ({os.path.relpath(log_path)})',
              flush=True)

    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
