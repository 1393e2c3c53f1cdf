# ============================================================================
# points.py : coverage data, exclusions and the report tables
# ============================================================================

import os
import re

RTL_DIR = 'rtl/'

# Units by file name prefix, longest first; the rest are shared wrappers
UNITS = ['hsd_slot_queue', 'hsd_lane_map', 'hsd_dll_ctl', 'hsd_replay', 'hsd_credit',
         'hsd_align', 'hsd_ltsm', 'hsd_top', 'hsd_csr', 'hsd_axi', 'hsd_msg', 'hsd_pkg',
         'hsd_sb', 'hsd_tx', 'hsd_rx', 'hsd_pm', 'hsd_fec']
WRAPPERS = 'wrappers'

LINE_RE = re.compile(r"^C '([^']*)' (\d+)$")


class InputError(Exception):
    pass


# ----------------------------------------------------------------------------
# Coverage data files
# ----------------------------------------------------------------------------
def read_data(path, totals):
    # Sums the counts of each point over every instance and every file read
    with open(path, errors='strict') as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith('# SystemC::Coverage-'):
        raise InputError(f'{path}: not a coverage data file')
    for number, line in enumerate(lines[1:], 2):
        match = LINE_RE.match(line)
        if not match:
            raise InputError(f'{path}:{number}: unparsed line')
        fields = {}
        for item in match.group(1).split('\x01'):
            if not item:
                continue
            if '\x02' not in item:
                raise InputError(f'{path}:{number}: unparsed field {item!r}')
            name, value = item.split('\x02', 1)
            fields[name] = value
        for name in ('f', 'l', 't'):
            if name not in fields:
                raise InputError(f'{path}:{number}: point without field {name}')
        key = (os.path.normpath(fields['f']), int(fields['l']), int(fields.get('n', '0')),
               fields['t'], fields.get('o', ''), fields.get('S', ''))
        if fields['t'] == 'user':
            key = key + (fields.get('h', ''),)
        totals[key] = totals.get(key, 0) + int(match.group(2))


def source_lines(spec, default):
    lines = set()
    if not spec:
        return {default}
    for part in spec.split(','):
        if '-' in part:
            low, high = part.split('-')
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return lines


def unit_of(path):
    name = os.path.splitext(os.path.basename(path))[0]
    for unit in UNITS:
        if name == unit or name.startswith(unit + '_'):
            return unit
    return WRAPPERS


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
# Each row: file, line, kind, text found on that line, reason. The text
# guards against the row drifting when the file changes. Kinds: line (the
# line), branch (every branch point on the line), region (every point from
# an `ifndef SYNTHESIS line to its `endif) and function (every point from a
# function's first line to its endfunction).
def read_exclusions(path):
    rows = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip('\n')
            if not line.strip() or line.startswith('#'):
                continue
            fields = line.split('\t')
            fields = [f.strip() for f in fields if f.strip()]
            if (len(fields) != 5 or not fields[1].isdigit() or
                    fields[2] not in ('line', 'branch', 'region', 'function')):
                raise InputError(f'{path}:{number}: unparsed exclusion')
            file_name, line_no, kind, text, reason = fields
            if len(reason.split()) < 3:
                raise InputError(f'{path}:{number}: exclusion without a reason')
            if not os.path.exists(file_name):
                raise InputError(f'{path}:{number}: no file {file_name}')
            with open(file_name) as source:
                source_text = source.read().splitlines()
            if int(line_no) > len(source_text) or text not in source_text[int(line_no) - 1]:
                raise InputError(f'{path}:{number}: {file_name}:{line_no} does not hold "{text}"')
            last = int(line_no)
            if kind == 'region':
                last = region_end(source_text, int(line_no))
                if last is None:
                    raise InputError(f'{path}:{number}: no `endif closes the region')
            if kind == 'function':
                last = function_end(source_text, int(line_no))
                if last is None:
                    raise InputError(f'{path}:{number}: no endfunction closes the function')
            rows.append({'file': os.path.normpath(file_name), 'line': int(line_no), 'last': last,
                         'kind': kind, 'text': text, 'reason': reason, 'row': number, 'used': 0})
    return rows


def region_end(source_text, first):
    depth = 0
    for number in range(first, len(source_text) + 1):
        word = source_text[number - 1].strip().split()
        if not word:
            continue
        if word[0] in ('`ifdef', '`ifndef'):
            depth += 1
        elif word[0] == '`endif':
            depth -= 1
            if depth == 0:
                return number
    return None


def function_end(source_text, first):
    for number in range(first, len(source_text) + 1):
        if source_text[number - 1].strip().startswith('endfunction'):
            return number
    return None


# ----------------------------------------------------------------------------
# Line and branch tables
# ----------------------------------------------------------------------------
def is_branch(key):
    return key[3] == 'branch' or (key[3] == 'line' and key[4] == 'case')


def code_tables(totals, exclusions):
    # Lines: a source line is hit when any block holding it is hit
    lines = {}
    branches = {}
    for key, count in totals.items():
        path, line, column, kind, comment, spec = key[:6]
        if not path.startswith(RTL_DIR) or kind == 'user':
            continue
        if kind == 'line':
            for number in source_lines(spec, line):
                lines[(path, number)] = lines.get((path, number), 0) + count
        if is_branch(key):
            branches[(path, line, column, comment)] = count

    excluded_lines = set()
    excluded_branches = set()
    for row in exclusions:
        if row['kind'] in ('line', 'region', 'function'):
            for number in range(row['line'], row['last'] + 1):
                if (row['file'], number) in lines:
                    excluded_lines.add((row['file'], number))
                    row['used'] += 1
        if row['kind'] in ('branch', 'region', 'function'):
            for branch in branches:
                if branch[0] == row['file'] and row['line'] <= branch[1] <= row['last']:
                    excluded_branches.add(branch)
                    row['used'] += 1

    table = {}
    for (path, number), count in lines.items():
        entry = table.setdefault(unit_of(path), [0, 0, 0, 0])
        if (path, number) in excluded_lines:
            continue
        entry[0] += 1
        entry[1] += count > 0
    for branch, count in branches.items():
        entry = table.setdefault(unit_of(branch[0]), [0, 0, 0, 0])
        if branch in excluded_branches:
            continue
        entry[2] += 1
        entry[3] += count > 0

    missed_lines = sorted(k for k, c in lines.items() if c == 0 and k not in excluded_lines)
    missed_branches = sorted(k for k, c in branches.items()
                             if c == 0 and k not in excluded_branches)
    return table, missed_lines, missed_branches, len(excluded_lines), len(excluded_branches)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# ----------------------------------------------------------------------------
# Cover points of the top-level suite
# ----------------------------------------------------------------------------
# Each row: cover label, tests that it relies on (or -), description
def read_cover_list(path):
    rows = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip('\n')
            if not line.strip() or line.startswith('#'):
                continue
            fields = [f.strip() for f in line.split('\t') if f.strip()]
            if len(fields) != 3 or not re.match(r'^cp_\w+$', fields[0]):
                raise InputError(f'{path}:{number}: unparsed cover point')
            rows.append({'label': fields[0], 'needs': fields[1], 'what': fields[2]})
    return rows


def cover_hits(totals):
    hits = {}
    for key, count in totals.items():
        if key[3] != 'user':
            continue
        label = key[4]
        if label.startswith('cp_'):
            hits[label] = hits.get(label, 0) + count
    return hits


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def report(data_files, top_files, options, report_path, partial, run_names=None):
    out = []
    status = 0

    def say(text=''):
        out.append(text)
        print(text)

    try:
        exclusions = read_exclusions(options.exclusions)
        cover_list = read_cover_list(options.cover_points)
        totals = {}
        hit_by = {}
        for path in data_files:
            single = {}
            read_data(path, single)
            name = os.path.splitext(os.path.basename(path))[0]
            for label, count in cover_hits(single).items():
                if count > 0:
                    hit_by.setdefault(label, []).append(name)
            for key, count in single.items():
                totals[key] = totals.get(key, 0) + count
    except (InputError, OSError, UnicodeDecodeError, ValueError) as error:
        print(f'coverage: {error}')
        return 1
    if not data_files:
        print('coverage: no coverage data')
        return 1

    table, missed_lines, missed_branches, ex_lines, ex_branches = code_tables(totals, exclusions)
    say(f'Line and branch coverage of {RTL_DIR} over {len(data_files)} tests')
    say()
    say(f'{"Unit":16s} {"Lines":>15s} {"Line %":>7s} {"Branches":>15s} {"Branch %":>8s}')
    total = [0, 0, 0, 0]
    for unit in sorted(table):
        lines, lines_hit, branches, branches_hit = table[unit]
        total = [a + b for a, b in zip(total, table[unit])]
        say(f'{unit:16s} {lines_hit:7d} / {lines:5d} {percent(lines_hit, lines):7.1f} '
            f'{branches_hit:7d} / {branches:5d} {percent(branches_hit, branches):8.1f}')
    line_pct = percent(total[1], total[0])
    branch_pct = percent(total[3], total[2])
    say(f'{"total":16s} {total[1]:7d} / {total[0]:5d} {line_pct:7.1f} '
        f'{total[3]:7d} / {total[2]:5d} {branch_pct:8.1f}')
    say(f'excluded: {ex_lines} lines and {ex_branches} branches '
        f'by {len(exclusions)} rows of {options.exclusions}')
    if total[0] == 0 or total[2] == 0:
        say('FAIL: no RTL points in the coverage data')
        status = 1
    if line_pct < options.min_line:
        say(f'FAIL: line coverage {line_pct:.1f}% below {options.min_line:.0f}%')
        status = 1
    if branch_pct < options.min_branch:
        say(f'FAIL: branch coverage {branch_pct:.1f}% below {options.min_branch:.0f}%')
        status = 1
    for row in exclusions:
        if row['used'] == 0 and not partial:
            say(f'FAIL: exclusion row {row["row"]} ({row["file"]}:{row["line"]}) '
                f'matches no {row["kind"]} point')
            status = 1

    say()
    say(f'Cover points of the test plan over {len(data_files)} tests')
    say()
    hits = cover_hits(totals)
    say(f'{"Cover point":28s} {"Hits":>8s} {"Tests":>5s}  {"Planned in":20s} Hit by')
    for row in cover_list:
        count = hits.get(row['label'])
        shown = 'missing' if count is None else str(count)
        tests = sorted(hit_by.get(row['label'], []))
        listed = ' '.join(tests[:4]) + (' ...' if len(tests) > 4 else '')
        say(f'{row["label"]:28s} {shown:>8s} {len(tests):5d}  {row["needs"]:20s} {listed}')
        if not top_files:
            continue
        if count is None:
            say(f'FAIL: cover point {row["label"]} is not in the coverage data')
            status = 1
        elif count == 0 and not partial:
            say(f'FAIL: cover point {row["label"]} never hit')
            status = 1
        if (run_names is not None and not partial and row['needs'] != '-'
                and row['needs'] not in run_names):
            say(f'FAIL: cover point {row["label"]} is planned in {row["needs"]}, '
                f'which the run leaves out')
            status = 1
    listed = {row['label'] for row in cover_list}
    for label in sorted(set(hits) - listed):
        say(f'FAIL: cover point {label} is not in {options.cover_points}')
        status = 1
    if not top_files and not partial:
        say('FAIL: no top-level test ran, so no cover point was read')
        status = 1

    with open(report_path, 'w') as handle:
        handle.write('\n'.join(out) + '\n')
        handle.write('\nLines never hit\n')
        for path, number in missed_lines:
            handle.write(f'{path}:{number}\n')
        handle.write('\nBranches never taken\n')
        for path, number, column, comment in missed_branches:
            handle.write(f'{path}:{number}:{column} {comment}\n')
    return status
