#!/usr/bin/env python3
"""Known answers for the fault-coverage flow: chain load order and two small netlists counted by hand."""

import argparse
import os
import re
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fault  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# Flops a and b (domain A) feed y = a & b, and y with c (domain B) feeds
# z = (a & b) | c. Flops a, b and c load from inputs, which are held at 0, and
# y and z drive outputs, which are not observed.
#
# Sites: the three input lines and their branches, the five flop outputs, the
# branches a, b and c, the two branches of a & b, the stem of the OR, its
# branch to z and the two output branches, 21 in all. The 42 stuck-at faults
# collapse into 20 classes:
#   each input at 0 and at 1 with its branch (6),
#   a0 = b0 = (a & b)0 with the flop outputs, a1, b1, (a & b)1,
#   c1 = (branch to OR)1 = OR1 = z.D1, c0, (branch to OR)0, OR0 = z.D0,
#   (branch to y)0, (branch to y)1, and y and z outputs at 0 and 1 (4).
# The 3 inputs at 0 are tied and the 4 output classes are unobservable. All 13
# others are detected once a, b and c take every value. With z's chain masked,
# the 4 classes that only z observes (c0, c1, branch to OR at 0, OR at 0)
# become unobservable too.
AND_OR = r"""
module and_or(clk_a, clk_b, a_in, b_in, c_in, y_out, z_out);
  input clk_a;
  input clk_b;
  input a_in;
  input b_in;
  input c_in;
  output y_out;
  output z_out;
  wire a, b, c, n1, n2, y, z;
  \$_DFF_P_ fa (.C(clk_a), .D(a_in), .Q(a));
  \$_DFF_P_ fb (.C(clk_a), .D(b_in), .Q(b));
  \$_DFF_P_ fc (.C(clk_b), .D(c_in), .Q(c));
  \$_AND_ g1 (.A(a), .B(b), .Y(n1));
  \$_OR_ g2 (.A(n1), .B(c), .Y(n2));
  \$_DFF_P_ fy (.C(clk_a), .D(n1), .Q(y));
  \$_DFF_P_ fz (.C(clk_b), .D(n2), .Q(z));
  assign y_out = y;
  assign z_out = z;
endmodule
"""

# Flop p toggles through an inverter and flop q copies p. Transition sites: the
# output of p, its branches to the inverter and to q, the inverter output and
# its branch back to p, q's output and its output branch, 14 faults. They
# collapse into 8 classes (the inverter joins its input branch to its output,
# single branches join their stems), and q's 2 output classes are unobservable.
# Two A pulses launch a transition on p at the first pulse and capture it at
# the second, which detects all 6 other classes. One A pulse detects none.
TOGGLE = r"""
module toggle(clk_a, q_out);
  input clk_a;
  output q_out;
  wire p, np, q;
  \$_NOT_ g1 (.A(p), .Y(np));
  \$_DFF_P_ fp (.C(clk_a), .D(np), .Q(p));
  \$_DFF_P_ fq (.C(clk_a), .D(p), .Q(q));
  assign q_out = q;
endmodule
"""

# Flops a and b feed n = a & b, which reaches nothing but an observe point of
# group 0: n & tp_en[0] & tp_mode is XORed into the D of flop z beside c. With
# every word zero the point is tied off and both stuck-at classes of n are
# proved undetectable; with group 0 enabled in one interval both are detected.
OBSERVE = r"""
module observe(clk_a, a_in, b_in, c_in, tp_en, tp_mode, y_out);
  input clk_a;
  input a_in;
  input b_in;
  input c_in;
  input [1:0] tp_en;
  input tp_mode;
  output y_out;
  wire a, b, c, n, act, obs, d, z;
  \$_DFF_P_ fa (.C(clk_a), .D(a_in), .Q(a));
  \$_DFF_P_ fb (.C(clk_a), .D(b_in), .Q(b));
  \$_DFF_P_ fc (.C(clk_a), .D(c_in), .Q(c));
  \$_AND_ g1 (.A(a), .B(b), .Y(n));
  \$_AND_ g2 (.A(tp_en[0]), .B(tp_mode), .Y(act));
  \$_AND_ g3 (.A(n), .B(act), .Y(obs));
  \$_XOR_ g4 (.A(c), .B(obs), .Y(d));
  \$_DFF_P_ fz (.C(clk_a), .D(d), .Q(z));
  assign y_out = z;
endmodule
"""

# Flops a and b feed n = a & b and m = n & a into flop z. The branch of a into
# m stuck at 1 leaves m = a & b, so no load detects it, while the branch of b
# stuck at 0 is detected by a = b = 1. Both reach z, so only the SAT frames can
# tell them apart.
REDUNDANT = r"""
module redundant(clk_a, a_in, b_in, z_out);
  input clk_a;
  input a_in;
  input b_in;
  output z_out;
  wire a, b, n, m, z;
  \$_DFF_P_ fa (.C(clk_a), .D(a_in), .Q(a));
  \$_DFF_P_ fb (.C(clk_a), .D(b_in), .Q(b));
  \$_AND_ g1 (.A(a), .B(b), .Y(n));
  \$_AND_ g2 (.A(n), .B(a), .Y(m));
  \$_DFF_P_ fz (.C(clk_a), .D(m), .Q(z));
  assign z_out = z;
endmodule
"""

RING_FEEDBACK = 0xB000_0000_0000_0001


class Checks:

    def __init__(self):
        self.passed = 0
        self.failed = 0

    def expect(self, condition, what):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print(f'FAIL: {what}')


def ring_step(ring):
    return ((ring << 1) & (2**64 - 1)) ^ (RING_FEEDBACK if ring >> 63 else 0)


def phase_shifter_taps():
    """Ring bits of each chain, read from the constant table's C++ copy."""
    with open(os.path.join(ROOT, 'dv', 'model', 'uvl_tables.h')) as header:
        text = header.read()
    body = text[text.index('kPhaseShifterTaps'):]
    body = body[body.index('=') + 1:body.index(';')]
    values = [int(value, 0) for value in re.findall(r'0[xX][0-9a-fA-F]+|\d+', body)]
    if len(values) != 3 * fault.CHAINS:
        raise ValueError(f'kPhaseShifterTaps holds {len(values)} values')
    return [values[3 * chain:3 * chain + 3] for chain in range(fault.CHAINS)]


TAPS = phase_shifter_taps()


def chain_input(ring, chain):
    taps = TAPS[chain]
    return ((ring >> taps[0]) ^ (ring >> taps[1]) ^ (ring >> taps[2])) & 1


def check_loads(checks, dumper, work):
    """Flop at position p of a chain (p = 0 next to the scan input) holds the bit of shift L-1-p."""
    shift_len, seed = 5, 0x0123_4567_89AB_CDEF
    mask = [0] * 8
    mask[3] = 0x8000_0000_0000_0001
    records = f'{work}/selftest_records.txt'
    with open(records, 'w') as out:
        out.write(f'0 2 3 1 3 0 {seed:016x} ' + ' '.join(f'{word:016x}' for word in mask) + '\n')
        out.write(f'1 2 3 1 3 0 {seed:016x} ' + ' '.join(f'{word:016x}' for word in mask) + ' a5c3\n')
    listing = subprocess.run([dumper, 'loads', records, str(fault.PATTERNS_PER_INTERVAL), str(shift_len),
                              str(fault.CAPTURE_K), f'{work}/selftest_loads.bin'],
                             check=True, capture_output=True, text=True).stdout
    windows, masks, tp_words = fault.parse_listing(listing)
    checks.expect(windows[0] == [(4, 0, 1), (6, 0, 1), (7, 1, 0), (8, 1, 1)], 'capture window read back')
    checks.expect(np.flatnonzero(masks[0]).tolist() == [192, 255], 'mask read back')
    checks.expect(tp_words == [0, 0xA5C3], f'test-point words read back from record word 11: {tp_words}')
    loads = fault.read_loads(f'{work}/selftest_loads.bin', 2, shift_len)[:1]

    chains = [0, 1, 63, 64, 200, 511]
    chain_of = np.array([chain for chain in chains for _ in range(shift_len)], dtype=np.int64)
    position_of = np.array([position for _ in chains for position in range(shift_len)], dtype=np.int64)
    packed = fault.chain_values(loads[0], shift_len, chain_of, position_of)
    bits = np.unpackbits(packed, axis=1, bitorder='little')

    ring, states = seed, []
    for _ in range(fault.PATTERNS_PER_INTERVAL * shift_len):
        states.append(ring)
        ring = ring_step(ring)
    wrong = 0
    for flop, (chain, position) in enumerate(zip(chain_of.tolist(), position_of.tolist())):
        for pattern in (0, 1, 2, fault.PATTERNS_PER_INTERVAL - 1):
            state = states[pattern * shift_len + shift_len - 1 - position]
            wrong += bits[flop, pattern] != chain_input(state, chain)
    checks.expect(wrong == 0, f'chain loads in shift order ({wrong} wrong bits)')


def netlist_from(text, work, name):
    path = f'{work}/selftest_{name}.v'
    with open(path, 'w') as out:
        out.write(text)
    return fault.Netlist(path, x_inputs=(), one_inputs=())


def exhaustive(netlist, names):
    """Every combination of the named flops, repeated over the interval, the other flops 0."""
    pattern = np.arange(fault.PATTERNS_PER_INTERVAL)
    bits = np.zeros((netlist.flop_count, fault.PATTERNS_PER_INTERVAL), dtype=np.uint8)
    for bit, name in enumerate(names):
        bits[netlist.flop_names.index(name)] = (pattern >> bit) & 1
    return np.packbits(bits, axis=1, bitorder='little')


def coverage(netlist, loaded, window, observed):
    value = fault.constants(netlist)
    seen = fault.observable_lines(netlist, value, observed)
    lists = fault.fault_lists(netlist, value, seen)
    good, _ = fault.good_frames(netlist, loaded, window)
    fault.simulate_interval(netlist, lists, good, window, observed)
    return {name: (len(entry['faults']), int(entry['proved'].sum()), int(entry['detected'].sum()))
            for name, entry in lists.items()}


def check_and_or(checks, work):
    netlist = netlist_from(AND_OR, work, 'and_or')
    loaded = exhaustive(netlist, ['fa', 'fb', 'fc'])
    window = [(3, 1, 1)]
    everything = np.ones(netlist.flop_count, dtype=bool)
    result = coverage(netlist, loaded, window, everything)
    checks.expect(result['stuck-at'] == (20, 7, 13), f'stuck-at on AND-OR, all observed: {result["stuck-at"]}')

    masked = everything.copy()
    masked[netlist.flop_names.index('fz')] = False
    result = coverage(netlist, loaded, window, masked)
    checks.expect(result['stuck-at'] == (20, 11, 9), f'stuck-at on AND-OR, z masked: {result["stuck-at"]}')

    good, _ = fault.good_frames(netlist, loaded, window)
    checks.expect(fault.cross_check(netlist, good, 15, np.random.default_rng(1)) == 0,
                  'first capture agrees with kyupy fault injection')


def check_toggle(checks, work):
    netlist = netlist_from(TOGGLE, work, 'toggle')
    loaded = exhaustive(netlist, ['fp', 'fq'])
    everything = np.ones(netlist.flop_count, dtype=bool)
    result = coverage(netlist, loaded, [(3, 1, 0), (4, 1, 0)], everything)
    checks.expect(result['transition'] == (8, 2, 6), f'transition, two A pulses: {result["transition"]}')
    result = coverage(netlist, loaded, [(3, 1, 0)], everything)
    checks.expect(result['transition'] == (8, 2, 0), f'transition, one A pulse: {result["transition"]}')
    result = coverage(netlist, loaded, [(3, 1, 0), (6, 1, 0)], everything)
    checks.expect(result['transition'] == (8, 2, 0), f'transition, pulses three edges apart: '
                  f'{result["transition"]}')


def check_test_points(checks, work):
    netlist = netlist_from(OBSERVE, work, 'observe')
    checks.expect(netlist.test_points == ['tp_en[0]', 'tp_en[1]', 'tp_mode'], f'test-point ports: '
                  f'{netlist.test_points}')
    held = fault.inputs_for(netlist, 0x1)
    checks.expect((held['tp_en[0]'], held['tp_en[1]'], held['tp_mode']) == (1, 0, 1),
                  'word 1 enables group 0 with tp_mode high')
    over = fault.inputs_over(netlist, [0x0, 0x1])
    checks.expect((over['tp_en[0]'], over['tp_en[1]']) == (None, 0), 'a group enabled in some intervals is not '
                  'a constant of the run')

    loaded = exhaustive(netlist, ['fa', 'fb', 'fc'])
    window = [(3, 1, 0)]
    everything = np.ones(netlist.flop_count, dtype=bool)
    stem = netlist.circuit.cells['g1'].outs[0].index
    for words, proved, detected in (([0x0, 0x0], True, False), ([0x0, 0x1], False, True)):
        value = fault.constants(netlist, fault.inputs_over(netlist, words))
        seen = fault.observable_lines(netlist, value, everything)
        lists = fault.fault_lists(netlist, value, seen)
        for word in words:
            good, _ = fault.good_frames(netlist, loaded, window, fault.inputs_for(netlist, word))
            fault.simulate_interval(netlist, lists, good, window, everything)
        entry = lists['stuck-at']
        classes = [index for index, (_, _, group) in enumerate(entry['faults'])
                   if (stem, 0) in group or (stem, 1) in group]
        checks.expect(len(classes) == 2 and all(entry['proved'][index] == proved for index in classes) and
                      all(entry['detected'][index] == detected for index in classes),
                      f'observe point with words {words}: n proved {proved}, detected {detected}')


def branch_into(netlist, cell, pin):
    """Line index of the branch that feeds a cell's input pin."""
    return netlist.circuit.cells[cell].ins[pin].index


def check_cubes(checks, work):
    """SAT cubes: a found cube detects its fault in simulation, a redundant fault is proved, a given-up one counted."""
    import cubes

    netlist = netlist_from(REDUNDANT, work, 'redundant')
    window = [(3, 1, 0)]
    everything = np.ones(netlist.flop_count, dtype=bool)
    inputs = fault.inputs_for(netlist, 0)
    generator = cubes.CubeGenerator(netlist, window, inputs, everything, 1)

    value = fault.constants(netlist)
    lists = fault.fault_lists(netlist, value, fault.observable_lines(netlist, value, everything))
    entry = lists['stuck-at']
    testable = (branch_into(netlist, 'g1', 1), fault.SA0)
    redundant = (branch_into(netlist, 'g2', 1), fault.SA1)
    index = {(line, kind): number for number, (_, _, group) in enumerate(entry['faults'])
             for line, kind in group}

    result, cube = generator.target(*testable)
    names = {netlist.flop_names[flop]: value for flop, value in cube.items()} if isinstance(cube, dict) else cube
    checks.expect(result == cubes.DETECTED and names == {'fa': True, 'fb': True},
                  f'cube for b stuck at 0 into n: {result} {names}')
    if result == cubes.DETECTED:
        loaded = cubes.fill_loads(netlist, [cube], np.random.default_rng(1))
        found = cubes.simulate_loads(netlist, lists, loaded, window, inputs, everything,
                                     {'stuck-at': np.array([index[testable]])})
        checks.expect(found['stuck-at'].tolist() == [index[testable]], 'the cube detects its fault in simulation')

    result, _ = generator.target(*redundant)
    checks.expect(result == cubes.UNTESTABLE, f'redundant branch of a into m proved untestable: {result}')

    class Options:
        seed = 1
        topup_patterns = 4
        topup_care = 16
        topup_batch = 4
        topup_conflicts = 100
        topup_time = 0

    lines = []
    patterns, _, found, outcome = cubes.generate(netlist, {'stuck-at': entry}, window, inputs, everything,
                                                 np.zeros(netlist.flop_count, dtype=np.int64),
                                                 np.arange(netlist.flop_count), Options, lines.append)
    targets = len(entry['chosen']) - int(entry['detected'][entry['chosen']].sum())
    given_up = sum(1 for state in outcome.values() if state == cubes.GIVEN_UP)
    checks.expect(not patterns and given_up == targets and
                  any(f'{targets} given up ({targets} time limit)' in line for line in lines),
                  f'a target past the time limit is counted as given up: {lines}')


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--dumper', required=True)
    parser.add_argument('--work', required=True)
    args = parser.parse_args()
    os.makedirs(args.work, exist_ok=True)

    checks = Checks()
    check_loads(checks, args.dumper, args.work)
    check_and_or(checks, args.work)
    check_toggle(checks, args.work)
    check_test_points(checks, args.work)
    check_cubes(checks, args.work)
    print(f'{checks.passed} passed, {checks.failed} failed')
    return 0 if checks.failed == 0 else 1


if __name__ == '__main__':
    sys.exit(main())
