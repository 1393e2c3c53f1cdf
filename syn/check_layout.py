#!/usr/bin/env python3
# ============================================================================
# check_layout.py : sign-off checks of one routed unit
# ============================================================================

import argparse
import json
import pathlib
import re
import sys

CORNERS = ('WC', 'BC')
CHECKS = ('setup', 'hold')
CLOCK_PORTS = {'i_clk'}
SIGNOFF_SECTIONS = ('design', 'timing', 'ports', 'routing')

# Commands that write_sdc may emit besides the port delays
SDC_COMMANDS = {
    'create_clock', 'set_clock_uncertainty', 'set_clock_latency', 'set_propagated_clock',
    'set_false_path', 'set_units', 'current_design', 'set_load', 'set_driving_cell',
    'set_max_transition', 'set_max_fanout', 'set_max_capacitance', 'set_clock_transition',
    'set_input_transition', 'set_timing_derate', 'set_min_delay', 'set_max_delay',
    'set_multicycle_path', 'set_operating_conditions', 'set_wire_load_model',
}


class CheckError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise CheckError(f'missing report {path}')
    return path.read_text().splitlines()


# ----------------------------------------------------------------------------
# Sign-off report of the final stage
# ----------------------------------------------------------------------------
LINE_PATTERNS = {
    'design': re.compile(r'^(cells|macros) (\d+)$|^(cell_area_um2|macro_area_um2|die_area_um2) '
                         r'([-0-9.]+)$'),
    'timing': re.compile(r'^corner (\S+) (setup|hold) ([-0-9.]+)$'),
    'ports': re.compile(r'^port (input|output|inout) (\S+)$'),
    'routing': re.compile(r'^(signal_nets|unrouted_nets) (\d+)$|^unrouted (\S+)$'),
}


def read_signoff(path, failures):
    figures = {'slack': {}, 'ports': {}}
    section = None
    seen = []
    ended = False
    for number, line in enumerate(read_lines(path), 1):
        if ended:
            raise CheckError(f'{path}:{number}: text after the end line')
        if line == 'end':
            ended = True
            continue
        match = re.match(r'^section (\S+)$', line)
        if match:
            section = match.group(1)
            if section not in SIGNOFF_SECTIONS or section in seen:
                raise CheckError(f'{path}:{number}: unexpected section {section}')
            seen.append(section)
            continue
        match = LINE_PATTERNS[section].match(line) if section else None
        if not match:
            raise CheckError(f'{path}:{number}: unparsed line: {line}')
        if section == 'design':
            name = match.group(1) or match.group(3)
            value = match.group(2) or match.group(4)
            figures[name] = float(value)
        elif section == 'timing':
            figures['slack'][(match.group(1), match.group(2))] = float(match.group(3))
        elif section == 'ports':
            figures['ports'][match.group(2)] = match.group(1)
        elif match.group(1):
            figures[match.group(1)] = int(match.group(2))
        else:
            failures.append(f'unrouted net {match.group(3)}')

    if not ended:
        raise CheckError(f'{path}: no end line, the report is cut short')
    for section in SIGNOFF_SECTIONS:
        if section not in seen:
            raise CheckError(f'{path}: section {section} is missing')
    for name in ('cells', 'cell_area_um2', 'macros', 'signal_nets', 'unrouted_nets'):
        if name not in figures:
            raise CheckError(f'{path}: {name} is missing')
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in figures['slack']:
                raise CheckError(f'{path}: {check} slack at corner {corner} is missing')
    if not figures['ports']:
        raise CheckError(f'{path}: no ports listed')
    if figures['signal_nets'] == 0:
        raise CheckError(f'{path}: no signal nets counted')
    return figures


# ----------------------------------------------------------------------------
# Port delays of the constraints in force at the end
# ----------------------------------------------------------------------------
def sdc_commands(lines):
    command = ''
    for line in lines:
        if line.strip().startswith('#') or not line.strip():
            continue
        command += line.rstrip('\\').strip() + ' '
        if not line.endswith('\\'):
            yield command.strip()
            command = ''
    if command:
        yield command.strip()


def read_port_delays(path):
    delays = {}
    for command in sdc_commands(read_lines(path)):
        words = command.split()
        name = words[0]
        if name in ('set_input_delay', 'set_output_delay'):
            ports = re.search(r'\[get_ports (?:\{([^}]+)\}|(\S+?))\]', command)
            clock = re.search(r'-clock \[get_clocks (?:\{([^}]+)\}|(\S+?))\]', command)
            if not ports or not clock:
                raise CheckError(f'{path}: unparsed delay: {command}')
            kinds = [kind for kind in ('min', 'max') if f'-{kind}' in words] or ['min', 'max']
            direction = 'input' if name == 'set_input_delay' else 'output'
            for port in (ports.group(1) or ports.group(2)).split():
                for kind in kinds:
                    delays.setdefault((direction, port), set()).add(kind)
        elif name not in SDC_COMMANDS:
            raise CheckError(f'{path}: unparsed command: {command}')
    return delays


# ----------------------------------------------------------------------------
# Router DRC report of the last iteration
# ----------------------------------------------------------------------------
def count_drc(path):
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith('violation type:'):
            count += 1
        elif not (line.startswith((' ', '\t')) and count > 0) and line.strip():
            raise CheckError(f'{path}:{number}: unparsed line: {line}')
    return count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('work', help='work folder of the unit')
    parser.add_argument('unit')
    parser.add_argument('--platform', default='asap7')
    parser.add_argument('--params', default='', help='parameters of the run, for the summary')
    parser.add_argument('--minutes', type=int, help='run time, for the summary')
    options = parser.parse_args()

    work = pathlib.Path(options.work)
    reports = work / 'reports' / options.platform / options.unit / 'base'
    logs = work / 'logs' / options.platform / options.unit / 'base'
    failures = []

    try:
        figures = read_signoff(reports / '6_signoff.rpt', failures)
        delays = read_port_delays(reports / '6_signoff.sdc')
        drc = count_drc(reports / '5_route_drc.rpt')
        read_lines(logs / '5_2_route.json')
        route = json.loads((logs / '5_2_route.json').read_text())
    except (CheckError, ValueError) as error:
        print(f'{options.unit}: {error}')
        return 1

    # Routing
    drc_metric = route.get('detailedroute__route__drc_errors')
    if drc_metric is None:
        failures.append('router DRC count is missing from the route metrics')
    elif drc_metric != drc:
        failures.append(f'router DRC count {drc_metric} differs from the report ({drc})')
    if drc:
        failures.append(f'{drc} router DRC violations')
    if figures['unrouted_nets']:
        failures.append(f'{figures["unrouted_nets"]} of {figures["signal_nets"]} nets unrouted')

    # Timing
    for (corner, check), slack in sorted(figures['slack'].items()):
        if slack < 0:
            failures.append(f'{check} slack {slack:.2f} ps at corner {corner}')

    # Port delays
    for port, direction in sorted(figures['ports'].items()):
        if port in CLOCK_PORTS:
            continue
        kinds = delays.get((direction, port), set())
        for kind in ('min', 'max'):
            if kind not in kinds:
                failures.append(f'{direction} {port} has no {kind} delay')

    slack = figures['slack']
    print(f'{options.unit:14s} cells {int(figures["cells"]):7d}  macros {int(figures["macros"]):2d}  '
          f'area {figures["cell_area_um2"] + figures.get("macro_area_um2", 0):10.1f} um2  '
          f'setup WC {slack[("WC", "setup")]:8.2f} BC {slack[("BC", "setup")]:8.2f}  '
          f'hold WC {slack[("WC", "hold")]:8.2f} BC {slack[("BC", "hold")]:8.2f}  drc {drc}'
          + (f'  {options.minutes} min' if options.minutes is not None else '')
          + (f'  {options.params}' if options.params else ''))
    for failure in failures[:40]:
        print(f'{options.unit}: {failure}')
    if len(failures) > 40:
        print(f'{options.unit}: {len(failures) - 40} more failures')
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
