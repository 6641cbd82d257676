#!/usr/bin/env python3
"""Largest fan-out in the input cones of chosen endpoints."""

import argparse
import collections
import json
import re
import sys


def is_sequential(cell_type):
    if cell_type.startswith('$'):
        return any(key in cell_type.lower() for key in ('dff', 'dlatch', '_sr_'))
    return cell_type.startswith(('DFF', 'fake', 'ASYNC'))


def is_buffer(cell_type):
    return cell_type in ('$not', '$pos', '$_NOT_', '$_BUF_') or re.match(r'(BUF|INV|HB)', cell_type)


def is_tie(cell_type):
    return cell_type.startswith('TIE')


class Netlist:
    def __init__(self, path, top, physical):
        design = json.load(open(path))
        self.modules = design['modules']
        self.module = self.modules[top]
        self.cells = self.module['cells']
        self.physical = physical
        self.driver = {}
        self.sinks = collections.defaultdict(list)
        for name, cell in self.cells.items():
            outputs = self.outputs(cell)
            for port, bits in cell['connections'].items():
                for bit in bits:
                    if isinstance(bit, str):
                        continue
                    if port in outputs:
                        self.driver[bit] = name
                    else:
                        self.sinks[bit].append(name)
        for port in self.module['ports'].values():
            if port['direction'] == 'output':
                for bit in port['bits']:
                    if not isinstance(bit, str):
                        self.sinks[bit].append(None)
        self.names = {}
        for name, net in self.module['netnames'].items():
            for index, bit in enumerate(net['bits']):
                if isinstance(bit, str):
                    continue
                label = f'{name}[{index}]' if len(net['bits']) > 1 else name
                if bit not in self.names or (name[0] != '$' and self.names[bit][0] == '$'):
                    self.names[bit] = label

    def outputs(self, cell):
        directions = cell.get('port_directions', {})
        if directions:
            return [port for port, direction in directions.items() if direction == 'output']
        ports = self.modules.get(cell['type'], {}).get('ports', {})
        return [port for port, info in ports.items() if info['direction'] == 'output']

    def output_bits(self, name):
        cell = self.cells[name]
        return [bit for port in self.outputs(cell) for bit in cell['connections'].get(port, [])
                if not isinstance(bit, str)]

    def fanout(self, bit):
        # Count through buffers and inverters unless the physical count is asked for
        count = 0
        for name in self.sinks[bit]:
            if name is not None and not self.physical and is_buffer(self.cells[name]['type']):
                count += sum(self.fanout(out) for out in self.output_bits(name))
            else:
                count += 1
        return count

    def endpoints(self, pattern):
        cell_pattern, port_pattern = pattern.split(':')
        bits = []
        for name, cell in self.cells.items():
            if not re.search(cell_pattern, name):
                continue
            for port, port_bits in cell['connections'].items():
                if re.fullmatch(port_pattern, port) and port not in self.outputs(cell):
                    bits.extend(bit for bit in port_bits if not isinstance(bit, str))
        return bits

    def cone(self, bits):
        # Walk back to flops, macros and ports
        fanouts = {}
        stack = list(bits)
        while stack:
            bit = stack.pop()
            if bit in fanouts:
                continue
            name = self.driver.get(bit)
            if name is not None and is_tie(self.cells[name]['type']):
                continue
            fanouts[bit] = self.fanout(bit)
            if name is None or is_sequential(self.cells[name]['type']):
                continue
            cell = self.cells[name]
            for port, port_bits in cell['connections'].items():
                if port not in self.outputs(cell):
                    stack.extend(b for b in port_bits if not isinstance(b, str))
        return fanouts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('netlist', help='Yosys JSON netlist')
    parser.add_argument('top', help='module to check')
    parser.add_argument('endpoints', nargs='+', help='cell regex:port regex, one group each')
    parser.add_argument('--physical', action='store_true',
                        help='count each net on its own, without looking through buffers')
    parser.add_argument('--limit', type=int, default=0,
                        help='fail when a cone holds a net of more loads')
    args = parser.parse_args()

    netlist = Netlist(args.netlist, args.top, args.physical)
    kind = 'physical' if args.physical else 'logical'
    print(f'fanout: {args.top} in {args.netlist}, {kind} count')
    status = 0
    for pattern in args.endpoints:
        bits = netlist.endpoints(pattern)
        if not bits:
            print(f'fanout: {pattern}: no endpoint found')
            status = 1
            continue
        fanouts = netlist.cone(bits)
        worst = max(fanouts, key=lambda bit: fanouts[bit])
        verdict = ''
        if args.limit and fanouts[worst] > args.limit:
            verdict = f', above the limit of {args.limit}'
            status = 1
        print(f'fanout: {pattern}: {len(bits)} endpoint bits, {len(fanouts)} nets in the cone, '
              f'largest {fanouts[worst]} loads on {netlist.names.get(worst, worst)}{verdict}')
    return status


if __name__ == '__main__':
    sys.exit(main())
