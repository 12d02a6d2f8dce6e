#!/usr/bin/env python3
"""Stuck-at and transition fault coverage of the reference partition under the block's patterns."""

import argparse
import math
import re
import subprocess
import sys
import time

import numpy as np

from kyupy import logic_sim, numba, sim, techlib, verilog

# Yosys internal gates as kyupy cells. A flop with asynchronous reset sees its
# reset pin as a gate on D, because the reset is held off for the whole test.
TECH_LIB = techlib.TechLib(r"""
$_BUF_ input(A) output(Y) Y=BUF1(A) ;
$_NOT_ input(A) output(Y) Y=INV1(A) ;
$_AND_ input(A,B) output(Y) Y=AND2(A,B) ;
$_NAND_ input(A,B) output(Y) Y=NAND2(A,B) ;
$_OR_ input(A,B) output(Y) Y=OR2(A,B) ;
$_NOR_ input(A,B) output(Y) Y=NOR2(A,B) ;
$_XOR_ input(A,B) output(Y) Y=XOR2(A,B) ;
$_XNOR_ input(A,B) output(Y) Y=XNOR2(A,B) ;
$_ANDNOT_ input(A,B) output(Y) BN=INV1(B) Y=AND2(A,BN) ;
$_ORNOT_ input(A,B) output(Y) BN=INV1(B) Y=OR2(A,BN) ;
$_MUX_ input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
$_DFF_P_ input(C,D) output(Q) Q=DFF(D,C) ;
$_DFF_PN0_ input(C,D,R) output(Q) DR=AND2(D,R) Q=DFF(DR,C) ;
$_DFF_PN1_ input(C,D,R) output(Q) RN=INV1(R) DR=OR2(D,RN) Q=DFF(DR,C) ;
""")

# Block geometry and the capture window (K = 1 + SCAN_EN_PART_STAGES, one partition stage)
CHAINS = 512
CAPTURE_K = 2
PATTERNS_PER_INTERVAL = 256
INTERVALS = 16

# A transition fault delays its slow edge by more than two and less than three
# clk periods, so a capture edge sees it when the launch was at most two edges
# earlier. The first capture after the shift is always at least three edges away.
SLOW_EDGES = 2

# Interval i uses CAPTURES[i % 2] (pulses A, pulses B, B first, stagger): four
# pulses per domain, each domain first in turn. Fewer pulses gave less coverage.
CAPTURES = [(4, 4, 0, 0), (4, 4, 1, 1)]
SEED_BASE = 0x5256_4C42_0000_0001

# Test-point word of each interval record, bit g enables group g, as chosen in
# the reference partition's documentation. The block holds tp_mode high for
# every capture of a run.
TP_WORDS = [0x0000, 0x3FDB, 0xF024, 0x3FDB, 0xB024, 0x3FDB, 0xF024, 0x3FDB,
            0x0000, 0x3FDB, 0xF024, 0x3FDB, 0xB024, 0x3FDB, 0xF024, 0x3FDB]

# Fault kinds: stuck-at 0 and 1, slow to rise and slow to fall
SA0, SA1, STR, STF = 0, 1, 2, 3

# Simulation primitives as plain integers for the kernel
BUF1, INV1 = int(sim.BUF1), int(sim.INV1)
AND2, AND3, AND4 = int(sim.AND2), int(sim.AND3), int(sim.AND4)
NAND2, NAND3, NAND4 = int(sim.NAND2), int(sim.NAND3), int(sim.NAND4)
OR2, OR3, OR4 = int(sim.OR2), int(sim.OR3), int(sim.OR4)
NOR2, NOR3, NOR4 = int(sim.NOR2), int(sim.NOR3), int(sim.NOR4)
XOR2, XOR3, XNOR2, XNOR3 = int(sim.XOR2), int(sim.XOR3), int(sim.XNOR2), int(sim.XNOR3)
MUX21 = int(sim.MUX21)
AND_CODES = (AND2, AND3, AND4)
NAND_CODES = (NAND2, NAND3, NAND4)
OR_CODES = (OR2, OR3, OR4)
NOR_CODES = (NOR2, NOR3, NOR4)


def splitmix64(state):
    state = (state + 0x9E37_79B9_7F4A_7C15) & (2**64 - 1)
    z = state
    z = ((z ^ (z >> 30)) * 0xBF58_476D_1CE4_E5B9) & (2**64 - 1)
    z = ((z ^ (z >> 27)) * 0x94D0_49BB_1331_11EB) & (2**64 - 1)
    return state, z ^ (z >> 31)


def natural_key(name):
    return [int(part) if part.isdigit() else part for part in re.split(r'(\d+)', name)]


class Netlist:
    """The levelized netlist with the tables the fault kernel works on."""

    def __init__(self, path, x_inputs=(), one_inputs=()):
        self.circuit = verilog.load(path, tlib=TECH_LIB)
        self.circuit.resolve_tlib_cells(TECH_LIB)
        self.remove_dangling()
        self.sim = logic_sim.LogicSim(self.circuit, sims=PATTERNS_PER_INTERVAL, m=2)
        ops = self.sim.ops
        self.op_code = ops[:, 0].astype(np.int64)
        self.op_out = ops[:, 1].astype(np.int64)
        self.op_in = ops[:, 2:6].astype(np.int64)
        self.loc = self.sim.c_locs.astype(np.int64)
        self.lines = len(self.circuit.lines)
        self.zero = self.sim.zero_idx

        # The scheduler fills unused inputs with whatever the node has (a flop's
        # clock behind its output buffer), so they are cleared here.
        for op, code in enumerate(self.op_code):
            self.op_in[op, arity(code):] = self.zero
        self.space = len(self.loc)

        # Readers of every line, pseudo-lines of the inputs and flops included
        reader_op = np.repeat(np.arange(len(ops)), 4)
        reader_line = self.op_in.reshape(-1)
        keep = reader_line != self.zero
        order = np.argsort(reader_line[keep], kind='stable')
        self.reader_list = reader_op[keep][order]
        counts = np.bincount(reader_line[keep], minlength=self.space)
        self.reader_ptr = np.concatenate([[0], np.cumsum(counts)]).astype(np.int64)
        self.driver_op = np.full(self.space, -1, dtype=np.int64)
        self.driver_op[self.op_out] = np.arange(len(ops))
        inputs = self.op_in[self.op_in < self.lines]
        if (self.driver_op[inputs] < 0).any():
            bad = inputs[self.driver_op[inputs] < 0]
            raise ValueError(f'lines read by the simulator but never evaluated: {bad[:5]}')

        # Ports and flops
        nodes = self.circuit.s_nodes
        self.io_count = len(self.circuit.io_nodes)
        self.flop_nodes = nodes[self.io_count:]
        self.flop_count = len(self.flop_nodes)
        self.flop_names = [node.name for node in self.flop_nodes]
        self.flop_ppi = self.sim.ppi_offset + self.io_count + np.arange(self.flop_count)
        self.flop_d = np.array([node.ins[0].index for node in self.flop_nodes], dtype=np.int64)
        self.flop_domain = np.array([self.clock_domain(node) for node in self.flop_nodes], dtype=np.int64)
        self.d_flop = np.full(self.space, -1, dtype=np.int64)
        self.d_flop[self.flop_d] = np.arange(self.flop_count)

        # Held inputs: resets at 1, declared X inputs unknown, every other input 0
        self.pi_index = {}
        for index, node in enumerate(self.circuit.io_nodes):
            if node.kind == 'input':
                self.pi_index[node.name] = index
        self.input_value = {}
        for name in self.pi_index:
            base = name.split('[')[0]
            if base in x_inputs:
                self.input_value[name] = None
            elif base in one_inputs:
                self.input_value[name] = 1
            else:
                self.input_value[name] = 0
        self.test_points = sorted(test_point_inputs(self, 0))

    def remove_dangling(self):
        """Drops signals that nothing reads, such as the far side of an assign.

        kyupy's scheduler leaves a net unevaluated when one of its branches reads
        nothing, so these must go before the simulator is built.
        """
        keep = set(self.circuit.io_nodes) | {node for node in self.circuit.nodes if node.kind == 'DFF'}
        for node in list(self.circuit.forks.values()):
            if node.circuit is not None and node not in keep and not any(node.outs.without_nones()):
                self.circuit.remove_dangling_nodes(node, keep=keep)

    def clock_domain(self, node):
        line = node.ins[1]
        while line.driver.kind == '__fork__' and len(line.driver.ins) > 0:
            line = line.driver.ins[0]
        name = line.driver.name
        if name.startswith('clk_a'):
            return 0
        if name.startswith('clk_b'):
            return 1
        raise ValueError(f'flop {node.name} is clocked by {name}')

    def fault_sites(self):
        """Lines that an operation drives, which excludes clock pins."""
        sites = np.unique(self.op_out)
        return sites[sites < self.lines]


def test_point_inputs(netlist, word, mode=1):
    """Values of the tp_en and tp_mode ports that the netlist has, for one test-point word."""
    values = {}
    for name in netlist.pi_index:
        match = re.fullmatch(r'tp_en\[(\d+)\]', name)
        if match:
            values[name] = (word >> int(match.group(1))) & 1
        elif name == 'tp_mode':
            values[name] = mode
    return values


def inputs_for(netlist, word):
    """Held input values of an interval with this test-point word, None for an X input."""
    held = dict(netlist.input_value)
    held.update(test_point_inputs(netlist, word))
    return held


def inputs_over(netlist, words):
    """Held input values over a whole run, None where an input is X or differs between intervals."""
    runs = [inputs_for(netlist, word) for word in words]
    return {name: runs[0][name] if all(run[name] == runs[0][name] for run in runs) else None
            for name in netlist.input_value}


# Scan stitching

def stitch(netlist, interleave=True):
    """Every block chain used, each in one domain, flops in natural name order, position 0 next to the scan input.

    The shift length is the shortest that fits, and each domain gets chains in
    proportion to its flops. With interleave, consecutive chains go to different
    64-chain groups (chain j of the stitching order is block chain
    64 * (j mod 8) + j div 8).
    """
    order = sorted(range(netlist.flop_count), key=lambda f: natural_key(netlist.flop_names[f]))
    per_domain = [[f for f in order if netlist.flop_domain[f] == domain] for domain in (0, 1)]
    shift_len = 1
    while sum(math.ceil(len(flops) / shift_len) for flops in per_domain) > CHAINS:
        shift_len += 1
    least = [math.ceil(len(flops) / shift_len) for flops in per_domain]
    share = round(CHAINS * len(per_domain[0]) / netlist.flop_count)
    counts = [max(least[0], min(CHAINS - least[1], share))]
    counts.append(CHAINS - counts[0] if per_domain[1] else 0)

    chain_of = np.zeros(netlist.flop_count, dtype=np.int64)
    position_of = np.zeros(netlist.flop_count, dtype=np.int64)
    chain_domain = []
    chain = 0
    for domain, flops in enumerate(per_domain):
        count = counts[domain]
        for index in range(count):
            members = flops[index * len(flops) // count:(index + 1) * len(flops) // count]
            for position, flop in enumerate(members):
                chain_of[flop] = chain
                position_of[flop] = position
            chain_domain.append(domain)
            chain += 1
    if interleave:
        groups = CHAINS // 64
        chain_of = (chain_of % groups) * 64 + chain_of // groups
    return shift_len, chain_of, position_of, chain_domain


# Patterns from the reference model

def schedule(dumper, capture):
    output = subprocess.run([dumper, 'schedule', *map(str, capture), str(CAPTURE_K)],
                            check=True, capture_output=True, text=True).stdout
    return [tuple(int(field) for field in line.split()) for line in output.splitlines()]


def interval_seeds(count, base=SEED_BASE):
    state, seeds = base, []
    for _ in range(count):
        state, value = splitmix64(state)
        seeds.append(value | 1)
    return seeds


def frame_tables(window, loaded_only=False):
    """Per capture edge: domain A and B pulses and the first frame still seen by a slow transition.

    With loaded_only, only transitions launched from the loaded state count.
    """
    times = [edge[0] for edge in window]
    clock_a = np.array([edge[1] for edge in window], dtype=np.int64)
    clock_b = np.array([edge[2] for edge in window], dtype=np.int64)
    first = np.array([min(g for g in range(f + 1) if times[g] >= times[f] - SLOW_EDGES)
                      for f in range(len(window))], dtype=np.int64)
    if loaded_only:
        first = np.where(first == 0, 0, np.arange(len(window)))
    return clock_a, clock_b, first


def read_loads(path, intervals, shift_len):
    words = np.fromfile(path, dtype='<u8')
    return words.reshape(intervals, PATTERNS_PER_INTERVAL, shift_len, CHAINS // 64)


def chain_values(loads, shift_len, chain_of, position_of):
    """Packed load of every flop: bit n of word w is pattern 64w+n."""
    shifts = shift_len - 1 - position_of
    bits = (loads[:, shifts, chain_of // 64] >> (chain_of % 64).astype(np.uint64)) & np.uint64(1)
    packed = np.packbits(bits.astype(np.uint8).T, axis=1, bitorder='little')
    return packed


# Three-valued constants and observability, for faults that no pattern can detect

UNKNOWN = 2


def constants(netlist, inputs=None):
    inputs = netlist.input_value if inputs is None else inputs
    value = np.full(netlist.space, UNKNOWN, dtype=np.int8)
    value[netlist.zero] = 0
    for name, index in netlist.pi_index.items():
        held = inputs[name]
        value[netlist.sim.ppi_offset + index] = UNKNOWN if held is None else held
    for code, out, inputs in zip(netlist.op_code, netlist.op_out, netlist.op_in):
        a, b, c, d = (int(value[i]) for i in inputs)
        value[out] = three_valued(code, a, b, c, d)
    return value


def three_valued(code, a, b, c, d):
    if code == BUF1:
        return a
    if code == INV1:
        return a if a == UNKNOWN else 1 - a
    if code in AND_CODES or code in NAND_CODES:
        ins = (a, b, c, d)[:arity(code)]
        result = 0 if 0 in ins else (1 if all(v == 1 for v in ins) else UNKNOWN)
        return result if code in AND_CODES or result == UNKNOWN else 1 - result
    if code in OR_CODES or code in NOR_CODES:
        ins = (a, b, c, d)[:arity(code)]
        result = 1 if 1 in ins else (0 if all(v == 0 for v in ins) else UNKNOWN)
        return result if code in OR_CODES or result == UNKNOWN else 1 - result
    if code in (XOR2, XOR3, XNOR2, XNOR3):
        ins = (a, b, c, d)[:arity(code)]
        if UNKNOWN in ins:
            return UNKNOWN
        result = sum(ins) % 2
        return result if code in (XOR2, XOR3) else 1 - result
    if code == MUX21:
        if c == 0:
            return a
        if c == 1:
            return b
        return a if a == b and a != UNKNOWN else UNKNOWN
    return UNKNOWN


def arity(code):
    for codes in (AND_CODES, NAND_CODES, OR_CODES, NOR_CODES):
        if code in codes:
            return (2, 3, 4)[codes.index(code)]
    return {XOR2: 2, XOR3: 3, XNOR2: 2, XNOR3: 3, MUX21: 3}.get(code, 1)


def observable_lines(netlist, value, observed_flops):
    """Lines with a structural path, not blocked by a constant, to a flop that is ever observed."""
    flop_observed = observed_flops.copy()
    while True:
        seen = np.zeros(netlist.space, dtype=bool)
        seen[netlist.flop_d[flop_observed]] = True
        for op in range(len(netlist.op_code) - 1, -1, -1):
            out = netlist.op_out[op]
            if not seen[out]:
                continue
            code = netlist.op_code[op]
            inputs = netlist.op_in[op]
            for pin, line in enumerate(inputs):
                if line == netlist.zero or not passes(code, pin, [int(value[i]) for i in inputs]):
                    continue
                seen[line] = True
        relay = seen[netlist.flop_ppi] & ~flop_observed
        if not relay.any():
            return seen
        flop_observed |= relay


def passes(code, pin, values):
    others = [v for index, v in enumerate(values[:arity(code)]) if index != pin]
    if code in AND_CODES or code in NAND_CODES:
        return 0 not in others
    if code in OR_CODES or code in NOR_CODES:
        return 1 not in others
    if code == MUX21:
        a, b, select = values[0], values[1], values[2]
        if pin == 0:
            return select != 1
        if pin == 1:
            return select != 0
        return not (a == b and a != UNKNOWN)
    return True


# Fault lists

class UnionFind:

    def __init__(self, size):
        self.parent = np.arange(size)

    def find(self, item):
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


def collapse(netlist, transition):
    """Equivalence classes of faults on every site: gate rules for stuck-at, buffers and inverters for transitions."""
    sites = netlist.fault_sites()
    readers = np.diff(netlist.reader_ptr)
    classes = UnionFind(2 * netlist.space)

    def key(line, kind):
        return 2 * line + kind

    for code, out, inputs in zip(netlist.op_code, netlist.op_out, netlist.op_in):
        for line in inputs:
            if line >= netlist.lines or readers[line] != 1:
                continue
            if code == BUF1:
                classes.union(key(line, 0), key(out, 0))
                classes.union(key(line, 1), key(out, 1))
            elif code == INV1:
                classes.union(key(line, 0), key(out, 1))
                classes.union(key(line, 1), key(out, 0))
            elif transition:
                continue
            elif code in AND_CODES:
                classes.union(key(line, 0), key(out, 0))
            elif code in NAND_CODES:
                classes.union(key(line, 0), key(out, 1))
            elif code in OR_CODES:
                classes.union(key(line, 1), key(out, 1))
            elif code in NOR_CODES:
                classes.union(key(line, 1), key(out, 0))

    members = {}
    for line in sites:
        for kind in (0, 1):
            members.setdefault(classes.find(key(line, kind)), []).append((int(line), kind))
    offset = STR if transition else SA0
    faults = [(group[0][0], group[0][1] + offset, group) for group in members.values()]
    return faults


def untestable(faults, value, seen, transition):
    """A class is proved undetectable when a member is tied to its stuck value, or cannot switch, or is unobservable."""
    flags = np.zeros(len(faults), dtype=bool)
    for index, (_, _, group) in enumerate(faults):
        for line, kind in group:
            if not seen[line] or (transition and value[line] != UNKNOWN) or \
                    (not transition and value[line] == kind):
                flags[index] = True
                break
    return flags


# Fault simulation kernel

@numba.njit(inline='always')
def evaluate(code, a, b, c, d):
    if code == BUF1:
        return a
    if code == INV1:
        return ~a
    if code == AND2:
        return a & b
    if code == NAND2:
        return ~(a & b)
    if code == OR2:
        return a | b
    if code == NOR2:
        return ~(a | b)
    if code == XOR2:
        return a ^ b
    if code == XNOR2:
        return ~(a ^ b)
    if code == MUX21:
        return (a & ~c) | (b & c)
    if code == AND3:
        return a & b & c
    if code == NAND3:
        return ~(a & b & c)
    if code == OR3:
        return a | b | c
    if code == NOR3:
        return ~(a | b | c)
    if code == XOR3:
        return a ^ b ^ c
    if code == XNOR3:
        return ~(a ^ b ^ c)
    if code == AND4:
        return a & b & c & d
    if code == NAND4:
        return ~(a & b & c & d)
    if code == OR4:
        return a | b | c | d
    return ~(a | b | c | d)


@numba.njit
def heap_push(heap, size, item):
    position = size
    heap[position] = item
    while position > 0:
        parent = (position - 1) // 2
        if heap[parent] <= heap[position]:
            break
        heap[parent], heap[position] = heap[position], heap[parent]
        position = parent
    return size + 1


@numba.njit
def heap_pop(heap, size):
    top = heap[0]
    size -= 1
    heap[0] = heap[size]
    position = 0
    while True:
        left = 2 * position + 1
        if left >= size:
            break
        child = left
        if left + 1 < size and heap[left + 1] < heap[left]:
            child = left + 1
        if heap[position] <= heap[child]:
            break
        heap[position], heap[child] = heap[child], heap[position]
        position = child
    return top, size


@numba.njit
def simulate_fault(line, kind, good, loc, op_code, op_out, op_in, reader_ptr, reader_list, driver_op,
                   flop_ppi, d_flop, flop_domain, clock_a, clock_b, first, zero,
                   value, changed, queued, heap, touched, state, diff, is_diff, natural):
    """Frames of one fault from the loaded state. Returns the number of flops left in error."""
    frames = good.shape[0]
    words = good.shape[2]
    diff_count = 0
    forced = np.zeros(words, dtype=np.uint64)
    result = np.zeros(words, dtype=np.uint64)
    for frame in range(frames):
        size = 0
        touched_count = 0

        # Flops in error from earlier edges and the fault site start the frame
        for index in range(diff_count):
            flop = diff[index]
            ppi = flop_ppi[flop]
            for word in range(words):
                value[ppi, word] = state[flop, word]
            changed[ppi] = True
            touched[touched_count] = ppi
            touched_count += 1
            for position in range(reader_ptr[ppi], reader_ptr[ppi + 1]):
                op = reader_list[position]
                if not queued[op]:
                    queued[op] = True
                    size = heap_push(heap, size, op)
        op = driver_op[line]
        if not queued[op]:
            queued[op] = True
            size = heap_push(heap, size, op)

        while size > 0:
            op, size = heap_pop(heap, size)
            queued[op] = False
            out = op_out[op]
            code = op_code[op]
            i0, i1, i2, i3 = op_in[op, 0], op_in[op, 1], op_in[op, 2], op_in[op, 3]
            for word in range(words):
                a = value[i0, word] if changed[i0] else good[frame, loc[i0], word]
                b = value[i1, word] if changed[i1] else good[frame, loc[i1], word]
                c = value[i2, word] if changed[i2] else good[frame, loc[i2], word]
                d = value[i3, word] if changed[i3] else good[frame, loc[i3], word]
                result[word] = evaluate(code, a, b, c, d)
            if out == line:
                for word in range(words):
                    natural[frame, word] = result[word]
                    if kind == SA0:
                        forced[word] = np.uint64(0)
                    elif kind == SA1:
                        forced[word] = ~np.uint64(0)
                    else:
                        forced[word] = result[word]
                        for earlier in range(first[frame], frame):
                            if kind == STR:
                                forced[word] &= natural[earlier, word]
                            else:
                                forced[word] |= natural[earlier, word]
                    result[word] = forced[word]
            differs = False
            for word in range(words):
                if result[word] != good[frame, loc[out], word]:
                    differs = True
            if differs:
                for word in range(words):
                    value[out, word] = result[word]
                changed[out] = True
                touched[touched_count] = out
                touched_count += 1
                for position in range(reader_ptr[out], reader_ptr[out + 1]):
                    reader = reader_list[position]
                    if not queued[reader]:
                        queued[reader] = True
                        size = heap_push(heap, size, reader)

        # Capture edge: clocked flops take the faulty D, the others keep their state
        kept = 0
        for index in range(diff_count):
            flop = diff[index]
            clocked = clock_a[frame] if flop_domain[flop] == 0 else clock_b[frame]
            if clocked:
                is_diff[flop] = False
            else:
                diff[kept] = flop
                kept += 1
        diff_count = kept
        for index in range(touched_count):
            touched_line = touched[index]
            flop = d_flop[touched_line]
            if flop >= 0:
                clocked = clock_a[frame] if flop_domain[flop] == 0 else clock_b[frame]
                if clocked and not is_diff[flop]:
                    for word in range(words):
                        state[flop, word] = value[touched_line, word]
                    is_diff[flop] = True
                    diff[diff_count] = flop
                    diff_count += 1
            changed[touched_line] = False
    return diff_count


@numba.njit(parallel=True)
def simulate_faults(lines, kinds, active, good, loc, op_code, op_out, op_in, reader_ptr, reader_list,
                    driver_op, flop_ppi, d_flop, flop_domain, clock_a, clock_b, first, zero, observed,
                    detected):
    threads = numba.get_num_threads()
    space = loc.shape[0]
    flops = flop_ppi.shape[0]
    ops = op_code.shape[0]
    words = good.shape[2]
    count = lines.shape[0]
    for thread in numba.prange(threads):
        value = np.zeros((space, words), dtype=np.uint64)
        changed = np.zeros(space, dtype=np.bool_)
        queued = np.zeros(ops, dtype=np.bool_)
        heap = np.zeros(ops, dtype=np.int64)
        touched = np.zeros(space, dtype=np.int64)
        state = np.zeros((flops, words), dtype=np.uint64)
        diff = np.zeros(flops, dtype=np.int64)
        is_diff = np.zeros(flops, dtype=np.bool_)
        natural = np.zeros((good.shape[0], words), dtype=np.uint64)
        for index in range(thread, count, threads):
            if not active[index]:
                continue
            left = simulate_fault(lines[index], kinds[index], good, loc, op_code, op_out, op_in, reader_ptr,
                                  reader_list, driver_op, flop_ppi, d_flop, flop_domain, clock_a, clock_b,
                                  first, zero, value, changed, queued, heap, touched, state, diff, is_diff,
                                  natural)
            hit = False
            for position in range(left):
                flop = diff[position]
                if observed[flop]:
                    hit = True
                is_diff[flop] = False
            detected[index] = hit


@numba.njit
def faulty_capture(line, kind, good, loc, op_code, op_out, op_in, reader_ptr, reader_list, driver_op,
                   flop_ppi, d_flop, flop_domain, zero, flop_d):
    """D value of every flop in the first frame with one stuck-at fault, for the cross-check."""
    space = loc.shape[0]
    flops = flop_ppi.shape[0]
    words = good.shape[2]
    value = np.zeros((space, words), dtype=np.uint64)
    changed = np.zeros(space, dtype=np.bool_)
    queued = np.zeros(op_code.shape[0], dtype=np.bool_)
    heap = np.zeros(op_code.shape[0], dtype=np.int64)
    touched = np.zeros(space, dtype=np.int64)
    state = np.zeros((flops, words), dtype=np.uint64)
    diff = np.zeros(flops, dtype=np.int64)
    is_diff = np.zeros(flops, dtype=np.bool_)
    natural = np.zeros((1, words), dtype=np.uint64)
    ones = np.ones(1, dtype=np.int64)
    first = np.zeros(1, dtype=np.int64)
    left = simulate_fault(line, kind, good[:1], loc, op_code, op_out, op_in, reader_ptr, reader_list, driver_op,
                          flop_ppi, d_flop, flop_domain, ones, ones, first, zero, value, changed, queued, heap,
                          touched, state, diff, is_diff, natural)
    captured = np.zeros((flops, words), dtype=np.uint64)
    for flop in range(flops):
        for word in range(words):
            captured[flop, word] = good[0, loc[flop_d[flop]], word]
    for position in range(left):
        flop = diff[position]
        for word in range(words):
            captured[flop, word] = state[flop, word]
    return captured


# Fault-free frames with kyupy's logic simulator

def good_frames(netlist, loaded, window, inputs=None):
    """Line values before every capture edge and the state unloaded after the window."""
    inputs = netlist.input_value if inputs is None else inputs
    logic = netlist.sim
    state = loaded.copy()
    frames = []
    for _, pulse_a, pulse_b in window:
        logic.s[0, :, 0, :] = 0
        for name, index in netlist.pi_index.items():
            logic.s[0, index, 0, :] = 255 if inputs[name] == 1 else 0
        logic.s[0, netlist.io_count:, 0, :] = state
        logic.s_to_c()
        logic.c_prop()
        values = logic.c[:, 0, :].copy()
        frames.append(values.view(np.uint64))
        captured = values[netlist.loc[netlist.flop_d]]
        clocked = np.where(netlist.flop_domain == 0, pulse_a, pulse_b).astype(bool)
        state[clocked] = captured[clocked]
    return np.stack(frames), state


def activity(good, window, loaded_only=False):
    """Per simulator location: took 0, took 1, rose or fell into an at-speed capture, in any pattern."""
    _, _, first = frame_tables(window, loaded_only)
    zero = (~good).any(axis=2).any(axis=0)
    one = good.any(axis=2).any(axis=0)
    rise = np.zeros_like(one)
    fall = np.zeros_like(one)
    for frame in range(1, len(window)):
        if first[frame] == frame:
            continue
        before_all = np.bitwise_and.reduce(good[first[frame]:frame], axis=0)
        before_any = np.bitwise_or.reduce(good[first[frame]:frame], axis=0)
        rise |= (good[frame] & ~before_all).any(axis=1)
        fall |= (~good[frame] & before_any).any(axis=1)
    return np.stack([zero, one, rise, fall])


def x_flops(netlist, window, inputs=None):
    """Flops that hold an X after the capture window, by structural reach from the X inputs.

    A line that the held inputs tie to a constant stops the X, so a disabled
    test point does not spread it.
    """
    inputs = netlist.input_value if inputs is None else inputs
    tied = constants(netlist, inputs) != UNKNOWN
    x_line = np.zeros(netlist.space, dtype=bool)
    state_x = np.zeros(netlist.flop_count, dtype=bool)
    sources = [netlist.sim.ppi_offset + index for name, index in netlist.pi_index.items() if inputs[name] is None]
    for _, pulse_a, pulse_b in window:
        x_line[:] = False
        x_line[sources] = True
        x_line[netlist.flop_ppi[state_x]] = True
        for out, ins in zip(netlist.op_out, netlist.op_in):
            if x_line[ins].any() and not tied[out]:
                x_line[out] = True
        clocked = np.where(netlist.flop_domain == 0, pulse_a, pulse_b).astype(bool)
        state_x = np.where(clocked, x_line[netlist.flop_d], state_x)
    return state_x


def kernel_tables(netlist):
    return (netlist.loc, netlist.op_code, netlist.op_out, netlist.op_in, netlist.reader_ptr,
            netlist.reader_list, netlist.driver_op, netlist.flop_ppi, netlist.d_flop, netlist.flop_domain)


def cross_check(netlist, good, sample, rng):
    """Compares first-frame captures of sampled stuck-at faults with kyupy's own fault injection."""
    logic = netlist.sim
    sites = netlist.fault_sites()
    mismatches = 0
    for line in rng.choice(sites, size=min(sample, len(sites)), replace=False):
        for kind in (0, 1):
            logic.c[:, 0, :] = good[0].view(np.uint8)
            logic.c_prop(fault_line=int(line), fault_mask=np.full(logic.c.shape[-1], 255, dtype=np.uint8),
                         fault_model=kind)
            expected = logic.c[netlist.loc[netlist.flop_d], 0, :].view(np.uint64)
            tables = kernel_tables(netlist)
            captured = faulty_capture(int(line), kind, good, *tables, netlist.zero, netlist.flop_d)
            if not np.array_equal(expected, captured):
                mismatches += 1
    return mismatches


# Flow

def fault_lists(netlist, value, seen, sample=0, seed=1):
    """Collapsed stuck-at and transition lists, with the faults proved undetectable and those to simulate."""
    lists = {}
    for name, transition in (('stuck-at', False), ('transition', True)):
        faults = collapse(netlist, transition)
        proved = untestable(faults, value, seen, transition)
        candidates = np.flatnonzero(~proved)
        if sample and sample < len(candidates):
            chosen = np.sort(np.random.default_rng(seed).choice(candidates, size=sample, replace=False))
        else:
            chosen = candidates
        lists[name] = dict(faults=faults, proved=proved, chosen=chosen,
                           lines=np.array([fault[0] for fault in faults], dtype=np.int64),
                           kinds=np.array([fault[1] for fault in faults], dtype=np.int64),
                           detected=np.zeros(len(faults), dtype=bool))
    return lists


def simulate_interval(netlist, lists, good, window, observed, loaded_only=False):
    """Marks the faults that this interval's patterns detect, given its fault-free frames."""
    clock_a, clock_b, first = frame_tables(window, loaded_only)
    for entry in lists.values():
        chosen = entry['chosen']
        active = ~entry['detected'][chosen]
        hits = np.zeros(len(chosen), dtype=bool)
        simulate_faults(entry['lines'][chosen], entry['kinds'][chosen], active, good, *kernel_tables(netlist),
                        clock_a, clock_b, first, netlist.zero, observed, hits)
        entry['detected'][chosen[hits]] = True


def wilson(detected, total, z=1.96):
    if total == 0:
        return 0.0, 0.0
    share = detected / total
    centre = (share + z * z / (2 * total)) / (1 + z * z / total)
    half = z * math.sqrt(share * (1 - share) / total + z * z / (4 * total * total)) / (1 + z * z / total)
    return centre - half, centre + half


def run(args):
    started = time.time()
    netlist = Netlist(args.netlist, x_inputs=args.x_inputs, one_inputs=args.one_inputs)
    shift_len, chain_of, position_of, chain_domain = stitch(netlist, interleave=args.chain_order == 'interleaved')
    print(f'netlist: {len(netlist.circuit.cells)} cells, {netlist.flop_count} flops '
          f'({int((netlist.flop_domain == 0).sum())} in A, {int((netlist.flop_domain == 1).sum())} in B), '
          f'{len(chain_domain)} chains of up to {shift_len}', flush=True)

    with open(f'{args.work}/chain_domains.txt', 'w') as domains:
        domains.write('# chain domain length\n')
        for chain in sorted(set(chain_of.tolist())):
            members = chain_of == chain
            domains.write(f'{chain} {"AB"[netlist.flop_domain[members][0]]} {int(members.sum())}\n')
    with open(f'{args.work}/chains.txt', 'w') as chains:
        chains.write('# chain position domain flop; position 0 is next to the scan input\n')
        for flop in sorted(range(netlist.flop_count), key=lambda f: (chain_of[f], position_of[f])):
            chains.write(f'{chain_of[flop]} {position_of[flop]} {"AB"[netlist.flop_domain[flop]]} '
                         f'{netlist.flop_names[flop]}\n')

    # Interval records: capture setting, seed and a mask that covers every chain an X reaches
    seeds = interval_seeds(args.intervals, args.seed_base)
    tp_words = [args.tp_words[interval % len(args.tp_words)] for interval in range(args.intervals)]
    records = []
    reach = {}
    for interval in range(args.intervals):
        capture = args.captures[interval % len(args.captures)]
        key = (capture, tp_words[interval])
        if key not in reach:
            reach[key] = x_flops(netlist, schedule(args.dumper, capture), inputs_for(netlist, tp_words[interval]))
        reached = reach[key]
        mask = np.zeros(CHAINS, dtype=bool)
        mask[chain_of[reached]] = True
        words = [sum(1 << bit for bit in range(64) if mask[64 * group + bit]) for group in range(8)]
        records.append((interval, *capture, 0, seeds[interval], words, tp_words[interval]))
    write_records(f'{args.work}/records.txt', records)
    listing = subprocess.run([args.dumper, 'loads', f'{args.work}/records.txt', str(PATTERNS_PER_INTERVAL),
                              str(shift_len), str(CAPTURE_K), f'{args.work}/loads.bin'],
                             check=True, capture_output=True, text=True).stdout
    windows, masks, applied = parse_listing(listing)
    if applied != tp_words:
        raise ValueError(f'test-point words read back from the image differ: {applied}')
    if netlist.test_points:
        print(f'test points: {len(netlist.test_points)} enable inputs, words per interval '
              f'{" ".join(f"{word:04x}" for word in applied)}', flush=True)
    else:
        print('test points: none in the netlist', flush=True)
    loads = read_loads(f'{args.work}/loads.bin', args.intervals, shift_len)
    if args.loads == 'random':
        loads = np.random.default_rng(args.seed).integers(0, 2**64, size=loads.shape, dtype=np.uint64)
    print(f'patterns: {args.intervals} intervals of {PATTERNS_PER_INTERVAL}, masked chains per interval: '
          f'{[int(mask.sum()) for mask in masks]}', flush=True)

    # Fault lists
    value = constants(netlist, inputs_over(netlist, applied))
    observed = [mask[chain_of] == 0 for mask in masks]
    seen = observable_lines(netlist, value, np.logical_or.reduce(observed))
    lists = fault_lists(netlist, value, seen, args.sample, args.seed)
    for name, entry in lists.items():
        print(f'{name}: {len(entry["faults"])} collapsed faults, {int(entry["proved"].sum())} proved '
              f'undetectable, {len(entry["chosen"])} simulated', flush=True)

    # Intervals. With a top-up interval, the last interval is simulated as the
    # pseudo-random interval of the records first, for the figures without it.
    rng = np.random.default_rng(args.seed)
    active = np.zeros((4, netlist.sim.c_len), dtype=bool)
    last = args.intervals - 1
    for interval in range(args.intervals):
        if args.topup and interval == last:
            before = {name: entry['detected'].copy() for name, entry in lists.items()}
        loaded = chain_values(loads[interval], shift_len, chain_of, position_of)
        good, _ = good_frames(netlist, loaded, windows[interval], inputs_for(netlist, applied[interval]))
        active |= activity(good, windows[interval], args.launch == 'loaded')
        if interval == 0 and args.check:
            mismatches = cross_check(netlist, good, args.check, rng)
            print(f'cross-check with kyupy fault injection: {2 * args.check} stuck-at faults, '
                  f'{mismatches} mismatches', flush=True)
            if mismatches:
                return 1
        simulate_interval(netlist, lists, good, windows[interval], observed[interval], args.launch == 'loaded')
        print(f'interval {interval}: ' + ', '.join(
            f'{name} {int(entry["detected"].sum())} detected' for name, entry in lists.items()) +
            f' ({time.time() - started:.0f} s)', flush=True)

    if args.topup:
        print('without the top-up interval:', flush=True)
        for name, entry in lists.items():
            print_coverage(name, entry)
        without = {name: entry['detected'].copy() for name, entry in lists.items()}
        for name, entry in lists.items():
            entry['detected'][:] = before[name]
        status = topup_interval(args, netlist, lists, records, shift_len, chain_of, position_of, windows[last],
                                observed[last], inputs_for(netlist, applied[last]), loads, active, started)
        if status:
            return status
        print('with the top-up interval:', flush=True)
        for name, entry in lists.items():
            gained = entry['detected'] & ~without[name]
            lost = without[name] & ~entry['detected']
            print(f'{name}: {int(gained.sum())} detected with the top-up interval and not without it, '
                  f'{int(lost.sum())} the other way round', flush=True)

    # Figures
    for name, entry in lists.items():
        print_coverage(name, entry)
        missed = entry['chosen'][~entry['detected'][entry['chosen']]]
        locations = netlist.loc[entry['lines'][missed]]
        kinds = entry['kinds'][missed]
        # Stuck-at 0 needs the line at 1 and a slow rise needs a rise, and so on
        needed = np.array([1, 0, 2, 3])[kinds]
        quiet = int((~active[needed, locations]).sum())
        what = 'never excited' if name == 'stuck-at' else 'never launched'
        print(f'{name}: of {len(missed)} undetected, {quiet} {what} by any pattern, '
              f'{len(missed) - quiet} not observed')
        np.save(f'{args.work}/{name}_detected.npy', entry['detected'])
        np.save(f'{args.work}/{name}_simulated.npy', entry['chosen'])
        write_undetected(f'{args.work}/{name}_undetected.txt', netlist, entry)
    print(f'run time {time.time() - started:.0f} s')
    return 0


def print_coverage(name, entry):
    total = len(entry['faults'])
    proved = int(entry['proved'].sum())
    chosen = entry['chosen']
    detected = int(entry['detected'][chosen].sum())
    if len(chosen) == total - proved:
        print(f'{name} coverage {100 * detected / (total - proved):.2f}%: {detected} detected of the '
              f'{total - proved} faults not proved undetectable ({total} collapsed, {proved} proved '
              f'undetectable, {100 * detected / total:.2f}% of all)', flush=True)
    else:
        low, high = wilson(detected, len(chosen))
        print(f'{name} coverage {100 * detected / len(chosen):.2f}% (95% interval {100 * low:.2f}% to '
              f'{100 * high:.2f}%): {detected} detected of a uniform sample of {len(chosen)} faults not '
              f'proved undetectable ({total} collapsed, {proved} proved undetectable)', flush=True)


def write_records(path, records):
    with open(path, 'w') as out:
        for index, pulses_a, pulses_b, b_first, stagger, low_toggle, seed, words, tp_word, *topup in records:
            out.write(f'{index} {pulses_a} {pulses_b} {b_first} {stagger} {low_toggle} {seed:016x} ' +
                      ' '.join(f'{word:016x}' for word in words) + f' {tp_word:04x}')
            if topup:
                patterns, channels, stream = topup
                out.write(f' {patterns} {channels} ' + ' '.join(f'{word:016x}' for word in stream))
            out.write('\n')


def topup_interval(args, netlist, lists, records, shift_len, chain_of, position_of, window, observed, inputs, loads,
                   active, started):
    """Cubes for the faults left by the other intervals, encoded into the last interval's seed and stream."""
    import cubes

    def log(text):
        print(text, flush=True)

    patterns, members, found, outcome = cubes.generate(netlist, lists, window, inputs, observed, chain_of,
                                                       position_of, args, log)
    if not patterns:
        print('top-up: no cube found, so the last interval stays pseudo-random')
        return 1
    solution = cubes.encode(args.dumper, args.work, patterns, shift_len, args.seed)
    left = sum(len(members[pattern]) for pattern in solution['left_out'])
    print(f'top-up encoding: D {solution["patterns"]}, C {solution["channels"]}, '
          f'{len(solution["stream"])} stream words, {len(solution["left_out"])} patterns not encoded ({left} cubes), '
          f'{solution["misses"]} care bits missed by the loads of the encoded patterns', flush=True)
    if solution['misses']:
        return 1

    # Records with the top-up interval, and the chain loads read back through the image
    last = len(records) - 1
    records = list(records)
    index, pulses_a, pulses_b, b_first, stagger, low_toggle, _, words, tp_word = records[last]
    records[last] = (index, pulses_a, pulses_b, b_first, stagger, low_toggle, solution['seed'], words, tp_word,
                     solution['patterns'], solution['channels'], solution['stream'])
    write_records(f'{args.work}/records_topup.txt', records)
    listing = subprocess.run([args.dumper, 'loads', f'{args.work}/records_topup.txt', str(PATTERNS_PER_INTERVAL),
                              str(shift_len), str(CAPTURE_K), f'{args.work}/loads_topup.bin'],
                             check=True, capture_output=True, text=True).stdout
    topup_line = [line for line in listing.splitlines() if line.startswith(f'interval {last} ')][0].split()
    words_read = int(topup_line[-1])
    topup_loads = read_loads(f'{args.work}/loads_topup.bin', len(records), shift_len)
    if not np.array_equal(topup_loads[:last], loads[:last]):
        print('top-up: the loads of the pseudo-random intervals changed with the top-up image')
        return 1
    print(f'top-up stream: {words_read} OTP words at {solution["channels"]} channels for '
          f'{solution["patterns"]} deterministic patterns', flush=True)

    # The interval as the block loads it, its deterministic patterns alone and its tail alone
    interval_loads = topup_loads[last]
    count = solution['patterns']
    open_faults = {name: entry['chosen'][~entry['detected'][entry['chosen']]] for name, entry in lists.items()}
    parts = {}
    deterministic = interval_loads.copy()
    deterministic[count:] = interval_loads[np.arange(count, PATTERNS_PER_INTERVAL) % count]
    parts['deterministic'] = deterministic
    if count < PATTERNS_PER_INTERVAL:
        tail = interval_loads.copy()
        tail[:count] = interval_loads[count + np.arange(count) % (PATTERNS_PER_INTERVAL - count)]
        parts['tail'] = tail
    found_by = {}
    for part, part_loads in parts.items():
        loaded = chain_values(part_loads, shift_len, chain_of, position_of)
        found_by[part] = cubes.simulate_loads(netlist, lists, loaded, window, inputs, observed, open_faults)

    loaded = chain_values(interval_loads, shift_len, chain_of, position_of)
    good, _ = good_frames(netlist, loaded, window, inputs)
    active |= activity(good, window, args.launch == 'loaded')
    simulate_interval(netlist, lists, good, window, observed, args.launch == 'loaded')
    print(f'interval {last} (top-up): ' + ', '.join(
        f'{name} {int(entry["detected"].sum())} detected' for name, entry in lists.items()) +
        f' ({time.time() - started:.0f} s)', flush=True)
    for name, entry in lists.items():
        only = np.setdiff1d(found_by['deterministic'][name], found_by.get('tail', {}).get(name, []))
        promised = [index for (list_name, index), state in outcome.items()
                    if list_name == name and state in (cubes.DETECTED, 'simulated')]
        missed = int((~entry['detected'][promised]).sum()) if promised else 0
        print(f'{name}: {len(only)} detected only by the top-up patterns, {missed} of the {len(promised)} '
              f'faults that a cube was found or simulated for are missed by the encoded patterns', flush=True)
    return 0


def parse_listing(listing):
    windows, masks, tp_words = [], [], []
    for line in listing.splitlines():
        fields = line.split()
        if fields[0] == 'interval':
            if int(fields[fields.index('low_toggle') + 1]) != 0:
                raise ValueError('LOW_TOGGLE must be 0')
            tp_words.append(int(fields[fields.index('tp') + 1], 16))
            words = [int(word, 16) for word in fields[fields.index('mask') + 1:fields.index('topup')]]
            masks.append(np.array([(words[chain // 64] >> (chain % 64)) & 1 for chain in range(CHAINS)],
                                  dtype=bool))
            windows.append([])
        else:
            windows[-1].append(tuple(int(field) for field in fields))
    return windows, masks, tp_words


def write_undetected(path, netlist, entry):
    """Undetected faults by the registers that their site reaches within one frame, for the analysis."""
    registers = sorted({re.sub(r'\[\d+\]', '', name) for name in netlist.flop_names})
    bit = {name: index for index, name in enumerate(registers)}
    reach = [0] * netlist.space
    for flop, line in enumerate(netlist.flop_d):
        reach[line] |= 1 << bit[re.sub(r'\[\d+\]', '', netlist.flop_names[flop])]
    for op in range(len(netlist.op_code) - 1, -1, -1):
        target = reach[netlist.op_out[op]]
        for line in netlist.op_in[op]:
            reach[line] |= target
    counts = {}
    for index in entry['chosen']:
        if entry['detected'][index]:
            continue
        mask = reach[entry['faults'][index][0]]
        names = [registers[position] for position in range(len(registers)) if mask >> position & 1]
        label = ' '.join(names) if len(names) <= 3 else f'{len(names)} registers'
        counts[label or '(outputs only)'] = counts.get(label or '(outputs only)', 0) + 1
    with open(path, 'w') as out:
        out.write('# undetected faults, registers reached within one frame\n')
        for label, count in sorted(counts.items(), key=lambda item: -item[1]):
            out.write(f'{count} {label}\n')


def word_list(text):
    words = [int(word, 16) for word in text.replace(',', ' ').split()]
    if not words or any(word >> 16 for word in words):
        raise argparse.ArgumentTypeError('test-point words are 16-bit hex values')
    return words


def capture_list(text):
    return [tuple(int(field) for field in item.split(',')) for item in text.split(';')]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--dumper', required=True)
    parser.add_argument('--work', required=True)
    parser.add_argument('--intervals', type=int, default=INTERVALS)
    parser.add_argument('--sample', type=int, default=0, help='simulate a uniform sample of this size')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--check', type=int, default=50, help='sites cross-checked with kyupy')
    parser.add_argument('--seed-base', type=lambda text: int(text, 0), default=SEED_BASE,
                        help='splitmix64 start of the interval seeds')
    parser.add_argument('--captures', type=capture_list, default=CAPTURES,
                        help='capture settings used in turn, as "A,B,B_FIRST,STAGGER;..."')
    parser.add_argument('--chain-order', choices=('interleaved', 'sequential'), default='interleaved',
                        help='sequential puts consecutive stitched chains on consecutive block chains')
    parser.add_argument('--launch', choices=('every', 'loaded'), default='every',
                        help='loaded counts only transitions launched from the loaded state')
    parser.add_argument('--loads', choices=('block', 'random'), default='block',
                        help='random replaces the chain loads by independent bits, for comparison only')
    parser.add_argument('--tp-words', type=word_list, default=TP_WORDS,
                        help='test-point word of each interval in hex, used in turn, "0" for none')
    parser.add_argument('--no-topup', dest='topup', action='store_false',
                        help='keep the last interval pseudo-random, as in release 1.2')
    parser.add_argument('--topup-time', type=float, default=1500, help='seconds of cube generation at most')
    parser.add_argument('--topup-conflicts', type=int, default=500, help='SAT conflicts per fault at most')
    parser.add_argument('--topup-patterns', type=int, default=PATTERNS_PER_INTERVAL,
                        help='deterministic patterns at most')
    parser.add_argument('--topup-care', type=int, default=112, help='care bits per pattern at most')
    parser.add_argument('--topup-batch', type=int, default=64, help='cubes fault-simulated together')
    parser.add_argument('--x-inputs', nargs='*', default=['irq_async'])
    parser.add_argument('--one-inputs', nargs='*', default=['rst_a_n', 'rst_b_n'])
    return run(parser.parse_args())


if __name__ == '__main__':
    sys.exit(main())
