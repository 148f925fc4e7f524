#!/usr/bin/env python3
# =============================================================================
# netlist_units.py : registers, clock gates and area per unit
# =============================================================================
"""Reads a gate netlist whose units are kept as modules and the Liberty files
of its cells, and prints one row per unit: copies, cells, registers, clock
gates, gated registers and area. A register is gated when its clock pin is
driven by the output of an integrated clock gate."""

import argparse
import re
import sys
from collections import defaultdict

# -----------------------------------------------------------------------------
# Liberty
# -----------------------------------------------------------------------------
CELL_RE = re.compile(r'^\s*cell\s*\(\s*"?([\w$]+)"?\s*\)\s*\{')
AREA_RE = re.compile(r'^\s*area\s*:\s*([0-9.eE+-]+)\s*;')
FF_RE = re.compile(r'^\s*ff\s*\(')
GATE_RE = re.compile(r'^\s*clock_gating_integrated_cell\s*:')


def read_liberty(paths):
    cells = {}
    for path in paths:
        name = None
        with open(path, encoding='utf-8', errors='replace') as handle:
            for line in handle:
                match = CELL_RE.match(line)
                if match:
                    name = match.group(1)
                    cells[name] = {'area': 0.0, 'register': False, 'gate': False}
                    continue
                if name is None:
                    continue
                match = AREA_RE.match(line)
                if match and cells[name]['area'] == 0.0:
                    cells[name]['area'] = float(match.group(1))
                elif FF_RE.match(line):
                    cells[name]['register'] = True
                elif GATE_RE.match(line):
                    cells[name]['gate'] = True
    return cells


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------
NAME = r'(?:\\\S+|[A-Za-z_][\w$]*)'
MODULE_RE = re.compile(r'^\s*module\s+(' + NAME + r')')
INSTANCE_RE = re.compile(r'^\s*(' + NAME + r')\s+(' + NAME + r')\s*\(')
PIN_RE = re.compile(r'\.(\w+)\s*\(\s*([^()]*?)\s*\)')
KEYWORDS = {'input', 'output', 'inout', 'wire', 'reg', 'assign', 'module', 'endmodule', 'supply0',
            'supply1'}


def read_netlist(path):
    """Returns {module: [(type, pins)]}, reading one statement at a time."""
    modules = defaultdict(list)
    module = None
    statement = []
    with open(path, encoding='utf-8', errors='replace') as handle:
        for line in handle:
            match = MODULE_RE.match(line)
            if match:
                module = match.group(1)
                statement = []
                continue
            if module is None:
                continue
            if statement or INSTANCE_RE.match(line):
                statement.append(line)
                if ';' not in line:
                    continue
                text = ''.join(statement)
                statement = []
                head = INSTANCE_RE.match(text)
                if head.group(1) in KEYWORDS:
                    continue
                pins = {pin: net for pin, net in PIN_RE.findall(text)}
                modules[module].append((head.group(1), pins))
    return modules


def unit_of(module):
    return re.split(r'__|\$', module)[0]


def summarise(modules, cells, clock_pin, gate_output):
    rows = {}
    for module, instances in modules.items():
        row = {'cells': 0, 'registers': 0, 'gates': 0, 'gated': 0, 'area': 0.0, 'macros': 0}
        gated_nets = {pins.get(gate_output) for kind, pins in instances
                      if kind in cells and cells[kind]['gate']}
        for kind, pins in instances:
            if kind not in cells:
                continue
            cell = cells[kind]
            row['cells'] += 1
            row['area'] += cell['area']
            if cell['gate']:
                row['gates'] += 1
            elif cell['register']:
                row['registers'] += 1
                if pins.get(clock_pin) in gated_nets:
                    row['gated'] += 1
            elif not kind.startswith('sg13g2_'):
                row['macros'] += 1
        rows[module] = row
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('netlist')
    parser.add_argument('liberty', nargs='+')
    parser.add_argument('--top', default='cpr_top')
    parser.add_argument('--clock-pin', default='CLK')
    parser.add_argument('--gate-output', default='GCLK')
    args = parser.parse_args()

    cells = read_liberty(args.liberty)
    modules = read_netlist(args.netlist)
    if args.top not in modules:
        sys.exit(f'netlist_units: no module {args.top} in {args.netlist}')
    rows = summarise(modules, cells, args.clock_pin, args.gate_output)

    # Units in the order of their first copy, glue of the top last
    units = {}
    for module, row in rows.items():
        unit = args.top + ' (glue)' if module == args.top else unit_of(module)
        total = units.setdefault(unit, {'copies': 0, 'cells': 0, 'registers': 0, 'gates': 0,
                                        'gated': 0, 'area': 0.0, 'macros': 0})
        total['copies'] += 1
        for key in ('cells', 'registers', 'gates', 'gated', 'area', 'macros'):
            total[key] += row[key]

    header = f"{'Unit':<18}{'Copies':>7}{'Cells':>10}{'Registers':>11}{'Gated':>9}" \
             f"{'Gates':>8}{'Macros':>8}{'Area um2':>14}"
    print(header)
    print('-' * len(header))
    order = sorted(units, key=lambda unit: unit.endswith('(glue)'))
    grand = defaultdict(float)
    for unit in order:
        total = units[unit]
        print(f"{unit:<18}{total['copies']:>7}{total['cells']:>10,}{total['registers']:>11,}"
              f"{total['gated']:>9,}{total['gates']:>8,}{total['macros']:>8}{total['area']:>14,.0f}")
        for key in ('cells', 'registers', 'gated', 'gates', 'macros', 'area'):
            grand[key] += total[key]
    print('-' * len(header))
    print(f"{'total':<18}{'':>7}{int(grand['cells']):>10,}{int(grand['registers']):>11,}"
          f"{int(grand['gated']):>9,}{int(grand['gates']):>8,}{int(grand['macros']):>8}"
          f"{grand['area']:>14,.0f}")
    if grand['cells'] == 0:
        sys.exit('netlist_units: no cell of the Liberty files found in the netlist')


if __name__ == '__main__':
    main()
