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

# Declarations: a type, optional packed ranges, names, no assignment
DECLARATION = re.compile(r'^\s*\w+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(,\s*\w+\s*)*;\s*(//.*)?$')


def mutate(line):
    code = line.split('//', 1)[0]
    tail = line[len(code):]
    if re.match(r'\s*for\b', code):
        return None, None

    # Hide the operator of a non-blocking assignment so it is never mutated
    hidden = None
    if not re.match(r'\s*assign\b', code):
        found = list(re.finditer(r'[\w\]\)]\s*(<=)\s', code))
        if found:
            hidden = found[-1].start(1)
            code = code[:hidden] + '\x00\x01' + code[hidden + 2:]

    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return name, new.replace('\x00\x01', '<=') + tail
    return None, None


def changed_lines(revision):
    # Line numbers of the working tree that differ from the revision, per file
    diff = subprocess.run(['git', 'diff', '-U0', revision, '--', 'rtl'], capture_output=True,
                          text=True, check=True).stdout
    lines = {}
    path = None
    for row in diff.splitlines():
        if row.startswith('+++ '):
            path = os.path.basename(row[4:]) if row[4:] != '/dev/null' else None
        elif row.startswith('@@') and path:
            match = re.search(r'\+(\d+)(?:,(\d+))?', row)
            start, count = int(match.group(1)), int(match.group(2) or 1)
            lines.setdefault(path, set()).update(range(start, start + count))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--table', default='dv/mutants/mutants.tsv')
    parser.add_argument('--count', type=int, default=30)
    parser.add_argument('--units', nargs='+', required=True,
                        help='unit=test pairs, for example hsd_replay=replay_basic')
    parser.add_argument('--since', help='add rows to the table, drawn only from lines '
                        'added or changed since this revision')
    options = parser.parse_args()

    changed = changed_lines(options.since) if options.since else None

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
                        if not line.strip() or SKIP.match(line) or DECLARATION.match(line):
                            continue
                        if changed is not None and number not in changed.get(path, ()):
                            continue
                        if re.search(r'begin\s*:\s*g_|\$(error|fatal)', line):
                            continue
                        candidates.append(f'{unit}\trtl/{path}\t{number}')
    drawn = subprocess.run(['shuf'], input='\n'.join(candidates), capture_output=True,
                           text=True, check=True).stdout.splitlines()

    # Every unit gets PER_UNIT faults, one control and one data where it can,
    # and the rest are taken in drawn order; half of all are control logic.
    per_unit = options.count // len(unit_tests)
    wanted = {'control': options.count // 2, 'data': options.count - options.count // 2}
    taken = {unit: {'control': 0, 'data': 0} for unit in unit_tests}
    rows = []
    used = set()

    def take(entry, unit, path, number, kind, operator, old, new):
        wanted[kind] -= 1
        taken[unit][kind] += 1
        used.add(entry)
        rows.append([unit, path, number, kind, operator, old.strip(), new.strip(),
                     unit_tests[unit]])

    mutable = []
    for entry in drawn:
        unit, path, number = entry.split('\t')
        with open(path) as handle:
            old = handle.read().splitlines()[int(number) - 1]
        operator, new = mutate(old)
        if operator is not None:
            kind = 'control' if CONTROL_HINTS.search(old) else 'data'
            mutable.append((entry, unit, path, number, kind, operator, old, new))

    for candidate in mutable:
        unit, kind = candidate[1], candidate[4]
        if taken[unit][kind] < (per_unit + 1) // 2 and sum(taken[unit].values()) < per_unit \
                and wanted[kind] > 0:
            take(*candidate)
    for candidate in mutable:
        if candidate[0] not in used and wanted[candidate[4]] > 0:
            take(*candidate)
        if not any(wanted.values()):
            break
    if options.since:
        with open(options.table) as handle:
            first = max([int(m.group(1)) for m in
                         (re.match(r'M(\d+)\t', line) for line in handle) if m] or [0])
        rows = [[f'M{first + i + 1:02d}'] + row for i, row in enumerate(rows)]
        with open(options.table, 'a', newline='') as handle:
            csv.writer(handle, delimiter='\t', lineterminator='\n').writerows(rows)
        print(f'{len(rows)} mutants added to {options.table}')
        return

    rows = [[f'M{i + 1:02d}'] + row for i, row in enumerate(rows)]

    if os.path.exists(options.table):
        sys.exit(f'{options.table} exists: later draws only add rows (use --since)')
    with open(options.table, 'w', newline='') as handle:
        handle.write('# Deliberate test bugs: one-line faults applied to a copy of the RTL, '
                     'never to the product\n')
        writer = csv.writer(handle, delimiter='\t', lineterminator='\n')
        writer.writerow(['id', 'unit', 'file', 'line', 'kind', 'operator', 'old', 'new', 'test'])
        writer.writerows(rows)
    print(f'{len(rows)} mutants written to {options.table}')


if __name__ == '__main__':
    main()
