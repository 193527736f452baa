#!/usr/bin/env python3
import argparse
import itertools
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
                    current = {'type': match.group(1), 'name': match.group(2), 'pins': {},
                               'first': number}
                continue
            match = PIN.match(line)
            if match:
                current['pins'][match.group(2)] = (match.group(3).strip(), number)
            elif line.strip() == ');':
                current['last'] = number
                cells.append(current)
                current = None
    return cells, lines


def is_flop(cell):
    return cell['type'].startswith('DFF')


def inputs(cell):
    return [net for pin, (net, _) in cell['pins'].items() if pin not in OUTPUT_PINS]


def port_of(net):
    return net.split('[')[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('netlist')
    parser.add_argument('output')
    parser.add_argument('--flop', required=True, help='regular expression of the flop instance')
    parser.add_argument('--reset', default='i_rst_n')
    args = parser.parse_args()

    cells, lines = parse(args.netlist)
    ports = {match.group(1) for line in lines
             for match in [re.match(r'^\s*output\s+(?:\[[^]]*\]\s*)?(\w+)\s*;', line)] if match}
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

    flops = [i for i, cell in enumerate(cells) if is_flop(cell) and re.search(args.flop, cell['name'])]
    if len(flops) != 1:
        sys.exit(f'plant: {len(flops)} flops match {args.flop}, expected one')
    flop = cells[flops[0]]

    # Nets of the flop's next-state logic that the reset reaches without
    # passing another flop.
    resets = {}

    def reaches_reset(net):
        pending = [net]
        visiting = set()
        while pending:
            current = pending[-1]
            if current in resets:
                pending.pop()
                continue
            if current in polarity:
                resets[current] = True
                pending.pop()
                continue
            if current not in driver or is_flop(cells[driver[current]]):
                resets[current] = False
                pending.pop()
                continue
            sources = inputs(cells[driver[current]])
            waiting = [source for source in sources if source not in resets]
            if not waiting:
                resets[current] = any(resets[source] for source in sources)
                pending.pop()
                continue
            if current in visiting:
                sys.exit(f'plant: combinational loop through {current}')
            visiting.add(current)
            pending.extend(waiting)
        return resets[net]

    # The flop's next state is computed with the reset held inactive. A gate
    # that feeds this flop alone has each reset input tied in place. A gate
    # that also feeds other logic or a port is copied for this flop, with the
    # copy's reset inputs tied, so every other flop keeps its reset.
    ties = []
    copies = []
    wires = []
    names = {cell['name'] for cell in cells}
    private = {}
    serial = itertools.count()

    def fresh(stem):
        name = f'plant_{stem}_{next(serial)}'
        while name in names:
            name = f'plant_{stem}_{next(serial)}'
        names.add(name)
        return name

    def tie(cell, label, text, first, pins, own):
        for pin in pins:
            source, number = cell['pins'][pin]
            if not reaches_reset(source):
                continue
            target = rewire(source, own)
            match = PIN.match(text[number - first])
            text[number - first] = f'{match.group(1)}{pin}({target}){match.group(4)}\n'
            if source in polarity:
                ties.append(f'{label} pin {pin} tied to {target} in place of {source}')

    def rewire(net, own):
        if net in polarity:
            return "1'b1" if polarity[net] else "1'b0"
        if net in private:
            return private[net]
        cell = cells[driver[net]]
        pins = [pin for pin in cell['pins'] if pin not in OUTPUT_PINS]
        if own and loads.get(net, 0) == 1 and port_of(net) not in ports:
            private[net] = net
            tie(cell, f'{cell["name"]} ({cell["type"]})', lines, 0, pins, True)
            return net
        wire = fresh('net')
        wires.append(wire)
        private[net] = wire
        name = fresh('cell')
        text = lines[cell['first']:cell['last'] + 1]
        text[0] = text[0].replace(cell['name'], name, 1)
        _, number = next(cell['pins'][pin] for pin in cell['pins'] if pin in OUTPUT_PINS)
        match = PIN.match(text[number - cell['first']])
        text[number - cell['first']] = f'{match.group(1)}{match.group(2)}({wire}){match.group(4)}\n'
        tie(cell, f'{name}, a copy of {cell["name"]} ({cell["type"]}),', text, cell['first'], pins, False)
        copies.append(''.join(text))
        return wire

    tie(flop, f'{flop["name"]} ({flop["type"]})', lines, 0, ['D'], True)
    if not ties:
        sys.exit(f'plant: no reset reaches the next state of {flop["name"]}')

    # Copies go at the end of the module, their output nets ahead of the first cell.
    first = min(cell['first'] for cell in cells)
    end = max(number for number, line in enumerate(lines) if line.strip() == 'endmodule')
    lines[end] = ''.join(copies) + lines[end]
    lines[first] = ''.join(f'  wire {wire};\n' for wire in wires) + lines[first]

    for line in ties:
        print(f'plant: {line}, for {flop["name"]}')
    if copies:
        print(f'plant: {len(copies)} shared gates copied for {flop["name"]} alone')
    with open(args.output, 'w') as handle:
        handle.writelines(lines)


if __name__ == '__main__':
    main()
