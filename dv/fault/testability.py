#!/usr/bin/env python3
"""Signal probabilities, observabilities and held storage of the reference partition netlist."""

import argparse
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fault  # noqa: E402


def register_of(name):
    return re.sub(r'\[\d+\]', '', re.sub(r'_reg(?=\[|$)', '', name))


def probabilities(netlist, word, x_probability=0.5):
    """COP signal probabilities for one frame from a random scan load, inputs held as in the test."""
    one = np.full(netlist.space, 0.5)
    one[netlist.zero] = 0.0
    for name, index in netlist.pi_index.items():
        held = netlist.input_value[name]
        one[netlist.sim.ppi_offset + index] = x_probability if held is None else held
    for name, value in fault.test_point_inputs(netlist, word, mode=1).items():
        one[netlist.sim.ppi_offset + netlist.pi_index[name]] = value
    for code, out, inputs in zip(netlist.op_code, netlist.op_out, netlist.op_in):
        one[out] = cop(code, [one[line] for line in inputs[:fault.arity(code)]])
    return one


def cop(code, ins):
    if code == fault.BUF1:
        return ins[0]
    if code == fault.INV1:
        return 1 - ins[0]
    if code in fault.AND_CODES or code in fault.NAND_CODES:
        value = float(np.prod(ins))
        return value if code in fault.AND_CODES else 1 - value
    if code in fault.OR_CODES or code in fault.NOR_CODES:
        value = 1 - float(np.prod([1 - v for v in ins]))
        return value if code in fault.OR_CODES else 1 - value
    if code in (fault.XOR2, fault.XOR3, fault.XNOR2, fault.XNOR3):
        value = 0.0
        for v in ins:
            value = value * (1 - v) + (1 - value) * v
        return value if code in (fault.XOR2, fault.XOR3) else 1 - value
    a, b, select = ins
    return a * (1 - select) + b * select


def sensitization(code, pin, ins):
    """Probability that the other inputs pass a change on this pin to the output."""
    others = [v for index, v in enumerate(ins) if index != pin]
    if code in fault.AND_CODES or code in fault.NAND_CODES:
        return float(np.prod(others))
    if code in fault.OR_CODES or code in fault.NOR_CODES:
        return float(np.prod([1 - v for v in others]))
    if code == fault.MUX21:
        a, b, select = ins
        if pin == 0:
            return 1 - select
        if pin == 1:
            return select
        return a * (1 - b) + b * (1 - a)
    return 1.0


def observabilities(netlist, one, observed):
    """COP observability at the flops of one frame, fanout branches combined as independent."""
    miss = np.ones(netlist.space)
    miss[netlist.flop_d[observed]] = 0.0
    for op in range(len(netlist.op_code) - 1, -1, -1):
        code = netlist.op_code[op]
        inputs = netlist.op_in[op][:fault.arity(code)]
        seen = 1 - miss[netlist.op_out[op]]
        if seen == 0:
            continue
        ins = [one[line] for line in inputs]
        for pin, line in enumerate(inputs):
            miss[line] *= 1 - seen * sensitization(code, pin, ins)
    return 1 - miss


def hold_select(netlist, flop):
    """The select line and held input of the multiplexer that feeds a flop back to itself, if any."""
    own = netlist.flop_ppi[flop]
    front = [netlist.flop_d[flop]]
    for _ in range(4):
        later = []
        for line in front:
            op = netlist.driver_op[line]
            if op < 0:
                continue
            code = netlist.op_code[op]
            inputs = netlist.op_in[op]
            if code == fault.MUX21:
                for pin in (0, 1):
                    if resolves_to(netlist, inputs[pin], own):
                        return inputs[2], pin
            later.extend(inputs[:fault.arity(code)])
        front = later
    return None, None


def resolves_to(netlist, line, target):
    for _ in range(4):
        if line == target:
            return True
        op = netlist.driver_op[line] if line < netlist.space else -1
        if op < 0 or netlist.op_code[op] != fault.BUF1:
            return False
        line = netlist.op_in[op][0]
    return line == target


def reach_labels(netlist):
    """Registers that each line reaches within one frame, as a label."""
    registers = sorted({register_of(name) for name in netlist.flop_names})
    bit = {name: index for index, name in enumerate(registers)}
    reach = [0] * netlist.space
    for flop, line in enumerate(netlist.flop_d):
        reach[line] |= 1 << bit[register_of(netlist.flop_names[flop])]
    for op in range(len(netlist.op_code) - 1, -1, -1):
        target = reach[netlist.op_out[op]]
        for line in netlist.op_in[op]:
            reach[line] |= target

    def label(line):
        names = [registers[n] for n in range(len(registers)) if reach[line] >> n & 1]
        return ' '.join(names) if len(names) <= 3 else f'{len(names)} registers'

    return label


def report(args):
    netlist = fault.Netlist(args.netlist, x_inputs=args.x_inputs, one_inputs=args.one_inputs)
    one = probabilities(netlist, args.tp_word)
    observed = np.ones(netlist.flop_count, dtype=bool)
    seen = observabilities(netlist, one, observed)
    lines = []

    # Held storage: flops that reload their own value unless a load enable is true
    lines.append('# held storage: register, flops, flops with a hold multiplexer, mean and least load probability')
    groups = {}
    for flop in range(netlist.flop_count):
        select, held_pin = hold_select(netlist, flop)
        entry = groups.setdefault(register_of(netlist.flop_names[flop]), dict(flops=0, held=0, loads=[]))
        entry['flops'] += 1
        if select is not None:
            entry['held'] += 1
            entry['loads'].append(one[select] if held_pin == 0 else 1 - one[select])
    held_flops = 0
    for name, entry in sorted(groups.items(), key=lambda item: -item[1]['held']):
        if not entry['held']:
            continue
        loads = np.array(entry['loads'])
        if loads.mean() < args.load_limit:
            held_flops += entry['held']
        lines.append(f'{name} {entry["flops"]} {entry["held"]} {loads.mean():.4f} {loads.min():.4f}')
    lines.append(f'# {held_flops} of {netlist.flop_count} flops load with a mean probability below '
                 f'{args.load_limit}')

    # Random-resistant lines: least stuck-at detection probability in one frame
    sites = netlist.fault_sites()
    location = sites
    detect = np.minimum(one[location], 1 - one[location]) * seen[location]
    hard = sites[detect < args.detect_limit]
    label = reach_labels(netlist)
    counts = {}
    for line in hard:
        counts[label(line)] = counts.get(label(line), 0) + 1
    lines.append(f'# random-resistant lines: {len(hard)} of {len(sites)} with a one-frame stuck-at detection '
                 f'probability below {args.detect_limit}, by the registers they reach')
    for name, count in sorted(counts.items(), key=lambda item: -item[1])[:args.top]:
        lines.append(f'{count} {name}')

    # Controllability: lines rarely at one value, by the registers they reach
    skewed = sites[np.minimum(one[sites], 1 - one[sites]) < args.control_limit]
    counts = {}
    for line in skewed:
        counts[label(line)] = counts.get(label(line), 0) + 1
    lines.append(f'# poorly controllable lines: {len(skewed)} with a probability of 0 or 1 below '
                 f'{args.control_limit} (held constants included), by the registers they reach')
    for name, count in sorted(counts.items(), key=lambda item: -item[1])[:args.top]:
        lines.append(f'{count} {name}')

    text = '\n'.join(lines) + '\n'
    with open(f'{args.work}/testability.txt', 'w') as out:
        out.write(text)
    print(text, end='')
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--work', required=True)
    parser.add_argument('--tp-word', type=lambda text: int(text, 0), default=0,
                        help='test-point word applied with tp_mode high')
    parser.add_argument('--load-limit', type=float, default=0.1)
    parser.add_argument('--detect-limit', type=float, default=1e-3)
    parser.add_argument('--control-limit', type=float, default=1e-3)
    parser.add_argument('--top', type=int, default=40)
    parser.add_argument('--x-inputs', nargs='*', default=['irq_async'])
    parser.add_argument('--one-inputs', nargs='*', default=['rst_a_n', 'rst_b_n'])
    return report(parser.parse_args())


if __name__ == '__main__':
    sys.exit(main())
