#!/usr/bin/env python3
# ============================================================================
# draw.py : draws one-line RTL faults into the mutant table
# ============================================================================

import argparse
import csv
import os
import re
import subprocess
import sys

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ('eq-ne',     r'==',             '!='),
    ('ne-eq',     r'!=',             '=='),
    ('and-or',    r'&&',             '||'),
    ('or-and',    r'\|\|',           '&&'),
    ('le-lt',     r'<=',             '<'),
    ('ge-gt',     r'>=',             '>'),
    ('lt-le',     r'(?<![<\-])<(?![<=])', '<='),
    ('gt-ge',     r'(?<![>\-])>(?![>=])', '>='),
    ('plus-minus', r'(?<!\+)\+(?![+:])', '-'),
    ('minus-plus', r'(?<![-:])-(?![-:>])', '+'),
    ('one-zero',  r"1'b1",           "1'b0"),
    ('zero-one',  r"1'b0",           "1'b1"),
    ('not-drop',  r'!(?!=)',         ''),
    ('bitand-or', r'(?<!&)&(?!&)',   '|'),
    ('bitor-and', r'(?<!\|)\|(?!\|)', '&'),
    ('xor-or',    r'\^',             '|'),
]

CONTROL_HINTS = re.compile(r'\b(if|case|state|valid|ready|take|grant|gnt|start|done|'
                           r'full|empty|last|req|ack|nak|clear|en)\b|_valid|_ready|_state|'
                           r'_done|_en\b|_r\b.*\?')

SKIP = re.compile(r'^\s*(//|`|module|endmodule|import|input|output|parameter|localparam|'
                  r'typedef|logic|assert|a_|assign\s+\w+\s*=\s*\w+\s*;|end|begin|else\s*$)')


def mutate(line):
    code = line.split('//', 1)[0]
    if '<=' in code and re.search(r'\w\s*<=\s', code):
        # Non-blocking assignment: only mutate its right-hand side
        lhs, rhs = code.split('<=', 1)
        prefix = lhs + '<='
    else:
        prefix, rhs = '', code
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, rhs)
        if match:
            new_rhs = rhs[:match.start()] + replacement + rhs[match.end():]
            tail = line[len(code):]
            return name, prefix + new_rhs + tail
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--table', default='dv/mutants/mutants.tsv')
    parser.add_argument('--count', type=int, default=30)
    parser.add_argument('--units', nargs='+', required=True,
                        help='unit=test pairs, for example hsd_replay=replay_basic')
    options = parser.parse_args()

    unit_tests = dict(u.split('=', 1) for u in options.units)
    candidates = []
    for unit in unit_tests:
        for path in sorted(os.listdir('rtl')):
            if path.startswith(unit) and path.endswith('.sv'):
                with open(os.path.join('rtl', path)) as handle:
                    in_asserts = False
                    for number, line in enumerate(handle, 1):
                        if 'ifndef SYNTHESIS' in line:
                            in_asserts = True
                        if in_asserts:
                            if line.strip().startswith('`endif'):
                                in_asserts = False
                            continue
                        if not line.strip() or SKIP.match(line):
                            continue
                        candidates.append(f'{unit}\trtl/{path}\t{number}')
    drawn = subprocess.run(['shuf'], input='\n'.join(candidates), capture_output=True,
                           text=True, check=True).stdout.splitlines()

    rows = []
    wanted = {'control': options.count // 2, 'data': options.count - options.count // 2}
    for entry in drawn:
        unit, path, number = entry.split('\t')
        with open(path) as handle:
            old = handle.read().splitlines()[int(number) - 1]
        operator, new = mutate(old)
        if operator is None:
            continue
        kind = 'control' if CONTROL_HINTS.search(old) else 'data'
        if wanted[kind] == 0:
            continue
        wanted[kind] -= 1
        rows.append([f'M{len(rows) + 1:02d}', unit, path, number, kind, operator,
                     old.strip(), new.strip(), unit_tests[unit]])
        if not any(wanted.values()):
            break

    if os.path.exists(options.table):
        sys.exit(f'{options.table} exists: later draws only add rows')
    with open(options.table, 'w', newline='') as handle:
        writer = csv.writer(handle, delimiter='\t', lineterminator='\n')
        writer.writerow(['id', 'unit', 'file', 'line', 'kind', 'operator', 'old', 'new', 'test'])
        writer.writerows(rows)
    print(f'{len(rows)} mutants written to {options.table}')


if __name__ == '__main__':
    main()
