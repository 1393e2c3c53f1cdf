#!/usr/bin/env python3
# ============================================================================
# check_budgets.py : port budgets against the wiring of the adapter
# ============================================================================

import argparse
import collections
import fnmatch
import json
import re
import sys

SEQUENTIAL = ('$dff', '$adff', '$sdff', '$aldff', '$dffe', '$adffe', '$sdffe', '$sdffce',
              '$aldffe', '$dffsr', '$dffsre', '$dlatch', '$adlatch', '$dlatchsr', '$mem')


class CheckError(Exception):
    pass


# ----------------------------------------------------------------------------
# Budget table of the constraints
# ----------------------------------------------------------------------------
def read_budgets(path):
    text = open(path).read()
    values = {}
    for name in ('setup_margin', 'hold_margin', 'clk_period', 'block_max', 'block_min',
                 'unit_max', 'unit_min_in', 'unit_min_out'):
        match = re.search(rf'^set\s+{name}\s+(-?\d+)\s*$', text, re.M)
        if not match:
            raise CheckError(f'{path}: no value for {name}')
        values[name] = int(match.group(1))

    entries = []
    lines = text.splitlines()
    number = 0
    while number < len(lines):
        line = lines[number]
        number += 1
        if not line.startswith('port_budget '):
            continue
        command = line
        while command.count('{') > command.count('}'):
            if number >= len(lines):
                raise CheckError(f'{path}: unclosed port_budget')
            command += ' ' + lines[number].strip()
            number += 1
        match = re.match(r'^port_budget\s+(\S+)\s+(input|output)\s+(block|\d+)\s+\{([^}]*)\}\s*$',
                         command)
        if not match:
            raise CheckError(f'{path}:{number}: unparsed budget: {command}')
        unit, direction, delay, patterns = match.groups()
        entries.append({'unit': unit, 'direction': direction, 'delay': delay,
                        'patterns': patterns.split(), 'line': number, 'used': set()})
    if not entries:
        raise CheckError(f'{path}: no port budgets')
    return values, entries


def port_delays(values, entries, unit, direction, port):
    """Max and min delay of one port, and whether it has the block budget."""
    if unit == 'hsd_top':
        return values['block_max'], values['block_min'], True
    found = None
    for entry in entries:
        if entry['unit'] != unit or entry['direction'] != direction:
            continue
        for pattern in entry['patterns']:
            if fnmatch.fnmatchcase(port, pattern):
                if found is not None:
                    raise CheckError(f'{unit} port {port} has two budgets')
                found = entry
                entry['used'].add(pattern)
    minimum = values['unit_min_in'] if direction == 'input' else values['unit_min_out']
    if found is None:
        return values['unit_max'], minimum, False
    if found['delay'] == 'block':
        return values['block_max'], values['block_min'], True
    return int(found['delay']), minimum, False


# ----------------------------------------------------------------------------
# Wiring between the layout tops
# ----------------------------------------------------------------------------
def read_wiring(path, top):
    design = json.load(open(path))
    modules = design['modules']
    if top not in modules:
        raise CheckError(f'{path}: no module {top}')
    body = modules[top]
    drivers = collections.defaultdict(list)
    loads = collections.defaultdict(list)
    gates = {}
    units = {}

    for name, port in body['ports'].items():
        for bit in port['bits']:
            end = ('top', top, name)
            (drivers if port['direction'] == 'input' else loads)[bit].append(end)

    for cell_name, cell in body['cells'].items():
        kind = cell['type']
        if kind.startswith('$'):
            sequential = kind.startswith(SEQUENTIAL)
            if not sequential:
                gates[cell_name] = cell
            for port, bits in cell['connections'].items():
                output = cell['port_directions'][port] == 'output'
                for bit in bits:
                    end = ('register', cell_name, port) if sequential else ('gate', cell_name, port)
                    (drivers if output else loads)[bit].append(end)
            continue
        unit = kind.split('$')[0]
        units[cell_name] = unit
        ports = modules[kind]['ports']
        for port, bits in cell['connections'].items():
            output = ports[port]['direction'] == 'output'
            for bit in bits:
                (drivers if output else loads)[bit].append(('unit', cell_name, port))
    return drivers, loads, gates, units, modules


def connections(drivers, loads, gates):
    """Every driver and load joined by wires or through gates of the glue."""
    gate_outputs = {}
    for name, cell in gates.items():
        gate_outputs[name] = [bit for port, bits in cell['connections'].items()
                              if cell['port_directions'][port] == 'output'
                              for bit in bits if isinstance(bit, int)]
    joined = set()
    for bit, ends in drivers.items():
        if not isinstance(bit, int):
            continue
        for source in ends:
            if source[0] == 'gate':
                continue
            stack = [(bit, False)]
            seen = set()
            while stack:
                current, through_gate = stack.pop()
                if current in seen:
                    continue
                seen.add(current)
                for sink in loads.get(current, []):
                    if sink[0] == 'gate':
                        stack.extend((out, True) for out in gate_outputs[sink[1]])
                    else:
                        joined.add((source, sink, through_gate))
    return joined


# ----------------------------------------------------------------------------
# Paths through units
# ----------------------------------------------------------------------------
def read_port_paths(path):
    paths = []
    for number, line in enumerate(open(path), 1):
        line = line.strip()
        if not line or line.startswith('#'):
            continue
        words = line.split()
        if len(words) != 3:
            raise CheckError(f'{path}:{number}: unparsed line: {line}')
        paths.append(tuple(words))
    return paths


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('sdc')
    parser.add_argument('wiring', help='netlist of the glue in JSON, layout tops as boxes')
    parser.add_argument('port_paths')
    parser.add_argument('--top', default='hsd_top')
    options = parser.parse_args()

    try:
        values, entries = read_budgets(options.sdc)
        drivers, loads, gates, units, modules = read_wiring(options.wiring, options.top)
        paths = read_port_paths(options.port_paths)
    except (CheckError, OSError, ValueError) as error:
        print(f'budgets: {error}')
        return 1

    setup = values['clk_period'] - values['setup_margin']
    hold = values['hold_margin']
    failures = []
    delays = {}

    def delay_of(end, direction):
        kind, name, port = end
        unit = units[name] if kind == 'unit' else options.top
        key = (unit, direction, port)
        if key not in delays:
            delays[key] = port_delays(values, entries, unit, direction, port)
        return unit, delays[key]

    # Every port of every unit gets its budget, so that unused entries show
    try:
        for name, unit in units.items():
            cell_type = next(kind for kind in modules if kind.split('$')[0] == unit)
            for port, info in modules[cell_type]['ports'].items():
                if port != 'i_clk':
                    delay_of(('unit', name, port), info['direction'])
    except CheckError as error:
        print(f'budgets: {error}')
        return 1

    counts = collections.Counter()
    block_reach = collections.defaultdict(set)
    for source, sink, through_gate in sorted(connections(drivers, loads, gates)):
        if source[0] == 'top' and source[2] == 'i_clk':
            continue
        if source[0] == 'register' or sink[0] == 'register':
            counts['glue register'] += 1
            if source[0] == 'unit':
                block_reach[(units[source[1]], 'output', source[2])].add('glue')
            if sink[0] == 'unit':
                block_reach[(units[sink[1]], 'input', sink[2])].add('glue')
            continue
        if source[0] == 'top' and sink[0] == 'top':
            failures.append(f'{source[2]} reaches {sink[2]} inside {options.top}')
            continue
        out_unit, (out_max, out_min, out_block) = delay_of(source, 'output')
        in_unit, (in_max, in_min, in_block) = delay_of(sink, 'input')
        where = f'{out_unit}.{source[2]} -> {in_unit}.{sink[2]}'
        if through_gate:
            counts['through glue gates'] += 1
        if source[0] == 'unit':
            block_reach[(out_unit, 'output', source[2])].add('top' if sink[0] == 'top' else 'unit')
        if sink[0] == 'unit':
            block_reach[(in_unit, 'input', sink[2])].add('top' if source[0] == 'top' else 'unit')
        if source[0] == 'top' or sink[0] == 'top':
            # The unit side must be no looser than the block budget
            counts['block port'] += 1
            unit_max, unit_min = (in_max, in_min) if source[0] == 'top' else (out_max, out_min)
            if unit_max < values['block_max'] or unit_min > values['block_min']:
                failures.append(f'{where}: {unit_max} / {unit_min} ps is looser than the block budget')
            continue
        counts['unit to unit'] += 1
        if out_max + in_max < setup:
            failures.append(f'{where}: {out_max} + {in_max} ps is under {setup} ps')
        if out_min + in_min > hold:
            failures.append(f'{where}: minimum {out_min} + {in_min} ps is over {hold} ps')

    # Block budgets only where the port reaches the fabric or PHY alone
    for (unit, direction, port), reached in sorted(block_reach.items()):
        _, _, block = delays[(unit, direction, port)]
        if block and reached != {'top'}:
            failures.append(f'{unit}.{port} has the block budget but reaches {sorted(reached)}')

    for entry in entries:
        if entry['unit'] not in set(units.values()):
            continue
        for pattern in entry['patterns']:
            if pattern not in entry['used']:
                failures.append(f'line {entry["line"]}: {entry["unit"]} {pattern} matches no port')

    # Share of each unit along its listed paths
    for unit, source, sink in paths:
        if unit not in set(units.values()):
            counts['path of a unit inside another'] += 1
            continue
        in_max = delays[(unit, 'input', source)][0]
        out_max = delays[(unit, 'output', sink)][0]
        share = setup - in_max - out_max
        print(f'path {unit:17s} {source:16s} {sink:18s} {in_max:5d} + {out_max:5d}, '
              f'{share:4d} ps in the unit')
        if share <= 0:
            failures.append(f'{unit} {source} -> {sink} leaves {share} ps in the unit')

    for name, count in sorted(counts.items()):
        print(f'budgets: {count} connections, {name}')
    for failure in failures:
        print(f'budgets: {failure}')
    print(f'budgets: {len(failures)} failures')
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
