#!/usr/bin/env python3
"""Stuck-at fault sites and a testbench copy of one unit's gate netlist."""

import argparse
import io
import json
import re
import sys

GATES = {
    '$_AND_': ('A', 'B'),
    '$_NAND_': ('A', 'B'),
    '$_OR_': ('A', 'B'),
    '$_NOR_': ('A', 'B'),
    '$_XOR_': ('A', 'B'),
    '$_XNOR_': ('A', 'B'),
    '$_ANDNOT_': ('A', 'B'),
    '$_ORNOT_': ('A', 'B'),
    '$_NOT_': ('A',),
    '$_BUF_': ('A',),
    '$_MUX_': ('A', 'B', 'S'),
}
FLOPS = {'$_DFF_PN0_': "1'b0", '$_DFF_PN1_': "1'b1", '$_DFF_P_': None}

# Input stuck-at values equivalent to an output stuck-at, per gate and pin
EQUIVALENT = {
    '$_AND_': {'A': {0: 0}, 'B': {0: 0}},
    '$_NAND_': {'A': {0: 1}, 'B': {0: 1}},
    '$_OR_': {'A': {1: 1}, 'B': {1: 1}},
    '$_NOR_': {'A': {1: 0}, 'B': {1: 0}},
    '$_ANDNOT_': {'A': {0: 0}, 'B': {1: 0}},
    '$_ORNOT_': {'A': {1: 1}, 'B': {0: 1}},
    '$_NOT_': {'A': {0: 1, 1: 0}},
    '$_BUF_': {'A': {0: 0, 1: 1}},
}


class UnionFind:

    def __init__(self):
        self.parent = {}

    def find(self, item):
        self.parent.setdefault(item, item)
        root = item
        while self.parent[root] != root:
            root = self.parent[root]
        while self.parent[item] != root:
            self.parent[item], item = root, self.parent[item]
        return root

    def union(self, first, second):
        first, second = self.find(first), self.find(second)
        if first != second:
            self.parent[max(first, second)] = min(first, second)


def public_name(name):
    return name.lstrip('\\')


class Netlist:

    def __init__(self, path, unit, clocks):
        module = json.load(open(path))['modules'][unit]
        self.unit = unit
        self.ports = module['ports']
        self.cells = []
        for name, cell in sorted(module['cells'].items()):
            kind = cell['type']
            if kind not in GATES and kind not in FLOPS:
                sys.exit(f'{unit}: cell type {kind} is not in the gate set')
            self.cells.append((name, kind, cell['connections']))

        # Readable name of every bit
        # Register and wire names first, port names only where there is none
        self.names = {}
        ports = set(module['ports'])
        order = sorted(module['netnames'].items(),
                       key=lambda item: (item[1]['hide_name'], item[0] in ports, len(item[0]), item[0]))
        for name, net in order:
            for index, bit in enumerate(net['bits']):
                if isinstance(bit, int) and bit not in self.names and not net['hide_name']:
                    label = public_name(name)
                    self.names[bit] = label if len(net['bits']) == 1 else f'{label}[{index}]'

        # Drivers and readers
        self.driver = {}
        self.readers = {}
        self.clock_bits = set()
        self.clock_ports = [port for port in self.ports if port in clocks]
        for port, info in self.ports.items():
            if info['direction'] == 'input':
                for index, bit in enumerate(info['bits']):
                    if port in clocks:
                        self.clock_bits.add(bit)
                    else:
                        self.driver[bit] = ('port', port, index)
        for number, (name, kind, pins) in enumerate(self.cells):
            out = 'Q' if kind in FLOPS else 'Y'
            self.driver[pins[out][0]] = ('cell', number, out)
            for pin, bits in pins.items():
                if pin in (out, 'C'):
                    continue
                if isinstance(bits[0], int):
                    self.readers.setdefault(bits[0], []).append(('cell', number, pin))
        for port, info in self.ports.items():
            if info['direction'] == 'output':
                for index, bit in enumerate(info['bits']):
                    if isinstance(bit, int):
                        self.readers.setdefault(bit, []).append(('port', port, index))

        # Sites: a stem on every driven bit that something reads, and a branch
        # on every reader of a bit with fanout
        self.sites = []
        self.stem = {}
        self.branch = {}
        for bit in sorted(self.driver):
            readers = self.readers.get(bit, [])
            if not readers:
                continue
            self.stem[bit] = len(self.sites)
            self.sites.append(('stem', bit, None))
            if len(readers) > 1:
                for reader in readers:
                    self.branch[(bit, reader)] = len(self.sites)
                    self.sites.append(('branch', bit, reader))

    def line_of(self, bit, reader):
        if (bit, reader) in self.branch:
            return self.branch[(bit, reader)]
        return self.stem.get(bit)

    def bit_label(self, bit):
        if bit in self.names:
            return self.names[bit]
        # Hidden nets are named after the first named net they reach
        seen, frontier = {bit}, [bit]
        while frontier:
            following = []
            for current in frontier:
                for reader in self.readers.get(current, []):
                    if reader[0] == 'port':
                        return f'cone of {reader[1]}[{reader[2]}]'
                    name, kind, pins = self.cells[reader[1]]
                    out = pins['Q' if kind in FLOPS else 'Y'][0]
                    if out in self.names:
                        return f'cone of {self.names[out]}'
                    if out not in seen:
                        seen.add(out)
                        following.append(out)
            frontier = following
        return f'net {bit}'

    def site_label(self, site):
        kind, bit, reader = self.sites[site]
        label = self.bit_label(bit)
        if kind == 'stem':
            return label
        if reader[0] == 'port':
            return f'{label} -> {reader[1]}[{reader[2]}]'
        name, cell_kind, pins = self.cells[reader[1]]
        out = pins['Q' if cell_kind in FLOPS else 'Y'][0]
        return f'{label} -> {cell_kind.strip("$_")}.{reader[2]} of {self.bit_label(out)}'

    def reset_sites(self):
        """Sites in the fan-in of an asynchronous reset pin, through the reset
        pins of the flops on the way."""
        sites = set()
        seen = set()
        frontier = [(pins['R'][0], ('cell', number, 'R')) for number, (name, kind, pins) in enumerate(self.cells)
                    if kind in FLOPS and FLOPS[kind] is not None]
        while frontier:
            bit, reader = frontier.pop()
            if not isinstance(bit, int):
                continue
            if (bit, reader) in self.branch:
                sites.add(self.branch[(bit, reader)])
            if bit in seen:
                continue
            seen.add(bit)
            if bit in self.stem:
                sites.add(self.stem[bit])
            driver = self.driver.get(bit)
            if driver and driver[0] == 'cell':
                name, kind, pins = self.cells[driver[1]]
                if kind in FLOPS:
                    following = ['R'] if 'R' in pins else []
                else:
                    following = [pin for pin in pins if pin != 'Y']
                frontier += [(pins[pin][0], ('cell', driver[1], pin)) for pin in following]
        return sites

    def collapse(self):
        classes = UnionFind()
        for number, (name, kind, pins) in enumerate(self.cells):
            if kind not in EQUIVALENT:
                continue
            out = self.stem.get(pins['Y'][0])
            if out is None:
                continue
            for pin, rules in EQUIVALENT[kind].items():
                bit = pins[pin][0]
                line = self.line_of(bit, ('cell', number, pin)) if isinstance(bit, int) else None
                if line is None:
                    continue
                for value_in, value_out in rules.items():
                    classes.union((line, value_in), (out, value_out))
        members = {}
        for site in range(len(self.sites)):
            for value in (0, 1):
                members.setdefault(classes.find((site, value)), []).append((site, value))
        return sorted(members.values())


def emit(netlist, parameters, out):
    sites = len(netlist.sites)
    wires = sorted(set(netlist.driver) | set(netlist.readers))

    def forced(expression, site):
        return f'(fault_force_en[{site}] ? fault_force_value : {expression})'

    def operand(bits, reader):
        bit = bits[0]
        if not isinstance(bit, int):
            return "1'b1" if bit == '1' else "1'b0"
        value = f'n{bit}'
        if (bit, reader) in netlist.branch:
            value = forced(value, netlist.branch[(bit, reader)])
        return value

    lines = ['// Generated by dv/selffault/instrument.py from the unit\'s Yosys netlist, for the testbench only',
             '// verilog_format: off']
    header = ''
    if parameters:
        header = ' #(\n' + ',\n'.join(f'    parameter int unsigned {name} = {value}' for name, value in parameters) + '\n)'
    port_lines = []
    for port, info in netlist.ports.items():
        width = len(info['bits'])
        range_text = f' [{width - 1}:0]' if width > 1 else ''
        port_lines.append(f'    {info["direction"]} wire{range_text} {port}')
    lines.append(f'module {netlist.unit}{header} (\n' + ',\n'.join(port_lines) + '\n);')
    for name, value in parameters:
        lines.append(f'  initial if ({name} != {value}) $fatal(1, "{netlist.unit} netlist built for {name} = {value}");')
    lines.append('  import "DPI-C" function int uvl_selffault_site();')
    lines.append('  import "DPI-C" function int uvl_selffault_value();')
    lines.append(f'  logic [{sites - 1}:0] fault_force_en;')
    lines.append('  logic fault_force_value;')
    lines.append('  initial begin')
    lines.append('    automatic int site = uvl_selffault_site();')
    lines.append("    fault_force_en = '0;")
    lines.append(f'    if (site >= 0 && site < {sites}) fault_force_en[site] = 1\'b1;')
    lines.append("    fault_force_value = uvl_selffault_value() != 0;")
    lines.append('  end')
    inputs = [port for port, info in netlist.ports.items() if info['direction'] == 'input' and port not in netlist.clock_ports]
    outputs = [port for port, info in netlist.ports.items() if info['direction'] == 'output']
    for bit in wires:
        if bit not in netlist.clock_bits:
            lines.append(f'  wire n{bit};')

    def stem(bit, expression):
        if bit in netlist.stem:
            expression = forced(expression, netlist.stem[bit])
        lines.append(f'  assign n{bit} = {expression};')

    for bit, (kind, port, index) in sorted((bit, d) for bit, d in netlist.driver.items() if d[0] == 'port'):
        width = len(netlist.ports[port]['bits'])
        stem(bit, f'{port}[{index}]' if width > 1 else port)

    for number, (name, kind, pins) in enumerate(netlist.cells):
        pin = {p: operand(pins[p], ('cell', number, p)) for p in pins if p not in ('Y', 'Q', 'C')}
        if kind in FLOPS:
            q = pins['Q'][0]
            clock = pins['C'][0]
            clock_port = next(port for port, info in netlist.ports.items() if clock in info['bits'])
            lines.append(f'  logic q{q};')
            if FLOPS[kind] is None:
                lines.append(f'  always @(posedge {clock_port}) q{q} <= {pin["D"]};')
            else:
                lines.append(f'  wire r{q} = {pin["R"]};')
                lines.append(f'  always @(posedge {clock_port} or negedge r{q})')
                lines.append(f'    if (!r{q}) q{q} <= {FLOPS[kind]};')
                lines.append(f'    else q{q} <= {pin["D"]};')
            stem(q, f'q{q}')
            continue
        a, b = pin.get('A'), pin.get('B')
        expression = {
            '$_AND_': f'{a} & {b}',
            '$_NAND_': f'~({a} & {b})',
            '$_OR_': f'{a} | {b}',
            '$_NOR_': f'~({a} | {b})',
            '$_XOR_': f'{a} ^ {b}',
            '$_XNOR_': f'~({a} ^ {b})',
            '$_ANDNOT_': f'{a} & ~{b}',
            '$_ORNOT_': f'{a} | ~{b}',
            '$_NOT_': f'~{a}',
            '$_BUF_': f'{a}',
            '$_MUX_': f'{pin.get("S")} ? {b} : {a}',
        }[kind]
        stem(pins['Y'][0], f'({expression})')

    state = state_vector(netlist, '')

    # The recording begins with the flop state at the first clk edge, where
    # the replay starts. Flops without a reset, and flops whose reset has not
    # yet taken effect, show their power-up value at the ports until loaded.
    lines.append('  int record_file = 0;')
    lines.append('  longint record_edges = 0;')
    lines.append('  initial begin')
    lines.append('    string record_path;')
    lines.append('    if (uvl_selffault_site() == -2 && $value$plusargs("selffault_record=%s", record_path))')
    lines.append('      record_file = $fopen(record_path, "w");')
    lines.append('  end')
    lines.append('  final if (record_file != 0) $fclose(record_file);')
    lines.append(f'  always @(posedge {netlist.clock_ports[0]})')
    lines.append('    if (record_file != 0) begin')
    lines.append(f'      if (record_edges == 0) $fwrite(record_file, "state %h\\n", {state});')
    lines.append('      record_edges <= record_edges + 1;')
    lines.append(f'      $fwrite(record_file, "%h %h\\n", {{{", ".join(inputs)}}}, {{{", ".join(outputs)}}});')
    lines.append('    end')

    for port, info in netlist.ports.items():
        if info['direction'] != 'output':
            continue
        width = len(info['bits'])
        for index, bit in enumerate(info['bits']):
            target = f'{port}[{index}]' if width > 1 else port
            lines.append(f'  assign {target} = {operand([bit], ("port", port, index))};')
    lines.append('endmodule')
    lines.append('// verilog_format: on')
    out.write('\n'.join(lines) + '\n')


def flop_bits(netlist):
    return [pins['Q'][0] for name, kind, pins in netlist.cells if kind in FLOPS]


# Every flop of the unit, the first flop of the cell list in bit 0
def state_vector(netlist, scope):
    return '{' + ', '.join(f'{scope}q{bit}' for bit in reversed(flop_bits(netlist))) + '}'


def emit_replay(netlist, out):
    inputs = [port for port, info in netlist.ports.items() if info['direction'] == 'input' and port not in netlist.clock_ports]
    outputs = [port for port, info in netlist.ports.items() if info['direction'] == 'output']

    def slices(ports):
        width = sum(len(netlist.ports[port]['bits']) for port in ports)
        low = width
        connection = {}
        for port in ports:
            size = len(netlist.ports[port]['bits'])
            low -= size
            connection[port] = f'[{low + size - 1}:{low}]'
        return width, connection

    in_width, in_slice = slices(inputs)
    out_width, out_slice = slices(outputs)
    lines = ['// Generated by dv/selffault/instrument.py, for the testbench only',
             '// verilog_format: off',
             'module uvl_selffault_replay (',
             f'    input wire {netlist.clock_ports[0]},',
             '    input wire replay_load,',
             f'    input wire [{len(flop_bits(netlist)) - 1}:0] replay_state,',
             f'    input wire [{in_width - 1}:0] replay_in,',
             f'    output wire [{out_width - 1}:0] replay_out',
             ');',
             f'  always @(posedge replay_load) {state_vector(netlist, "u_unit.")} = replay_state;',
             f'  {netlist.unit} u_unit (',
             f'      .{netlist.clock_ports[0]}({netlist.clock_ports[0]}),']
    connections = [f'      .{port}(replay_in{in_slice[port]})' for port in inputs]
    connections += [f'      .{port}(replay_out{out_slice[port]})' for port in outputs]
    lines.append(',\n'.join(connections))
    lines += ['  );', 'endmodule', '// verilog_format: on']
    out.write('\n'.join(lines) + '\n')


# An unchanged netlist keeps its date, so the harness is not rebuilt for a
# change in the labels alone
def write_if_changed(path, text):
    try:
        if open(path).read() == text:
            return
    except OSError:
        pass
    with open(path, 'w') as out:
        out.write(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--json', required=True)
    parser.add_argument('--unit', required=True)
    parser.add_argument('--netlist', required=True, help='instrumented SystemVerilog to write')
    parser.add_argument('--faults', required=True, help='collapsed fault list to write')
    parser.add_argument('--clock', action='append', default=[])
    parser.add_argument('--replay', help='replay wrapper to write')
    parser.add_argument('--reset-classes', help='list of the fault classes on a reset path to write')
    parser.add_argument('--parameter', action='append', default=[], help='NAME=VALUE the netlist was built for')
    args = parser.parse_args()

    netlist = Netlist(args.json, args.unit, set(args.clock))
    classes = netlist.collapse()
    parameters = [tuple(text.split('=', 1)) for text in args.parameter]
    text = io.StringIO()
    emit(netlist, parameters, text)
    write_if_changed(args.netlist, text.getvalue())
    if args.replay:
        text = io.StringIO()
        emit_replay(netlist, text)
        write_if_changed(args.replay, text.getvalue())
    text = io.StringIO()
    text.write('# unit\tindex\tsite\tvalue\tclass_size\tnet\n')
    for index, members in enumerate(classes):
        site, value = members[0]
        label = re.sub(r'\s+', ' ', netlist.site_label(site))
        text.write(f'{args.unit}\t{index}\t{site}\t{value}\t{len(members)}\t{label}\n')
    write_if_changed(args.faults, text.getvalue())

    # A fault on a reset path can change the state before the first clk edge
    # in the top-level run, so the replay, which starts from the fault-free
    # state at that edge, cannot screen it
    if args.reset_classes:
        reset = netlist.reset_sites()
        text = io.StringIO()
        text.write('# index of every collapsed class with a member on a reset path\n')
        for index, members in enumerate(classes):
            if any(site in reset for site, value in members):
                text.write(f'{index}\n')
        write_if_changed(args.reset_classes, text.getvalue())
    stems = sum(1 for site in netlist.sites if site[0] == 'stem')
    print(f'{args.unit}: {len(netlist.cells)} cells, {stems} stems, {len(netlist.sites) - stems} branches, '
          f'{2 * len(netlist.sites)} faults, {len(classes)} collapsed')


if __name__ == '__main__':
    main()
