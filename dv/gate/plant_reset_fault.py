#!/usr/bin/env python3
import argparse
import re
import sys

INSTANCE = re.compile(r'^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$')
PIN = re.compile(r'^(\s*\.)(\w+)\((.*)\)(,?)\s*$')
OUTPUT_PINS = {'Y', 'Q', 'QN', 'CON', 'SN', 'GCLK'}


def parse(path):
    cells = []
    lines = []
    current = None
    with open(path) as handle:
        for number, line in enumerate(handle):
            lines.append(line)
            if current is None:
                match = INSTANCE.match(line)
                if match and match.group(1) not in ('module', 'input', 'output', 'wire'):
                    current = {'type': match.group(1), 'name': match.group(2), 'pins': {}}
                continue
            match = PIN.match(line)
            if match:
                current['pins'][match.group(2)] = (match.group(3).strip(), number)
            elif line.strip() == ');':
                cells.append(current)
                current = None
    return cells, lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('netlist')
    parser.add_argument('output')
    parser.add_argument('--flop', required=True, help='regular expression of the flop instance')
    parser.add_argument('--reset', default='i_rst_n')
    args = parser.parse_args()

    cells, lines = parse(args.netlist)
    driver = {}
    loads = {}
    for index, cell in enumerate(cells):
        for pin, (net, _) in cell['pins'].items():
            if pin in OUTPUT_PINS:
                driver[net] = index
            else:
                loads[net] = loads.get(net, 0) + 1

    # reset nets and their polarity, through buffers and inverters
    polarity = {args.reset: 1}
    changed = True
    while changed:
        changed = False
        for cell in cells:
            if not cell['type'].startswith(('BUF', 'INV', 'HB')):
                continue
            source = cell['pins'].get('A', (None, 0))[0]
            target = cell['pins'].get('Y', (None, 0))[0]
            if source in polarity and target not in polarity:
                inverted = cell['type'].startswith('INV')
                polarity[target] = 1 - polarity[source] if inverted else polarity[source]
                changed = True

    flops = [i for i, cell in enumerate(cells)
             if cell['type'].startswith('DFF') and re.search(args.flop, cell['name'])]
    if len(flops) != 1:
        sys.exit(f'plant: {len(flops)} flops match {args.flop}, expected one')
    flop = cells[flops[0]]

    # Only gates that feed this flop alone are changed, so every other flop
    # keeps its reset. A reset pin tied to its inactive value lets the flop
    # load its next state in reset as well.
    ties = []
    pending = [flop['pins']['D'][0]]
    seen = set()
    while pending:
        net = pending.pop()
        if net in seen or net not in driver or loads.get(net, 0) != 1:
            continue
        seen.add(net)
        cell = cells[driver[net]]
        if cell['type'].startswith('DFF'):
            continue
        for pin, (source, number) in cell['pins'].items():
            if pin in OUTPUT_PINS:
                continue
            if source in polarity:
                ties.append((cell, pin, source, number))
            else:
                pending.append(source)
    if not ties:
        sys.exit(f'plant: no reset pin feeds only {flop["name"]}')

    for cell, pin, source, number in ties:
        value = "1'b1" if polarity[source] else "1'b0"
        match = PIN.match(lines[number])
        lines[number] = f'{match.group(1)}{pin}({value}){match.group(4)}\n'
        print(f'plant: {cell["name"]} ({cell["type"]}) pin {pin} tied to {value} in place of {source}, '
              f'which fed {flop["name"]}')
    with open(args.output, 'w') as handle:
        handle.writelines(lines)


if __name__ == '__main__':
    main()
