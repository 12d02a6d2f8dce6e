"""SAT test cubes over the capture window of a top-up interval, and their packing into patterns."""

import subprocess
import time

import numpy as np

from kyupy import numba
from pysat.solvers import Solver

import fault

# Literal 1 is the constant true. The load of flop i is variable 2 + i.
TRUE = 1
FIRST_LOAD_VAR = 2

BUF1, INV1, MUX21 = fault.BUF1, fault.INV1, fault.MUX21
AND2, NAND2, OR2, NOR2 = fault.AND2, fault.NAND2, fault.OR2, fault.NOR2
XOR2, XNOR2 = fault.XOR2, fault.XNOR2
SA0, SA1, STR, STF = fault.SA0, fault.SA1, fault.STR, fault.STF

ALL_LANES = np.uint64(0xFFFF_FFFF_FFFF_FFFF)

# Outcomes of one target fault
DETECTED, UNTESTABLE, GIVEN_UP = 'detected', 'untestable', 'given up'


# Literals of the fault-free frames. Buffers and inverters share their input's
# variable, so only the other gates get one.

@numba.njit
def good_literals(op_code, op_out, op_in, flop_ppi, flop_d, clocked, base, first_var):
    frames = clocked.shape[0]
    flops = flop_ppi.shape[0]
    literal = np.zeros((frames, base.shape[0]), dtype=np.int64)
    next_var = first_var
    for frame in range(frames):
        row = literal[frame]
        row[:] = base
        for flop in range(flops):
            if frame == 0:
                row[flop_ppi[flop]] = FIRST_LOAD_VAR + flop
            elif clocked[frame - 1, flop]:
                row[flop_ppi[flop]] = literal[frame - 1, flop_d[flop]]
            else:
                row[flop_ppi[flop]] = literal[frame - 1, flop_ppi[flop]]
        for op in range(op_code.shape[0]):
            code = op_code[op]
            if code == BUF1:
                row[op_out[op]] = row[op_in[op, 0]]
            elif code == INV1:
                row[op_out[op]] = -row[op_in[op, 0]]
            else:
                row[op_out[op]] = next_var
                next_var += 1
    return literal, next_var


# Lines of every frame that the fault can reach, and those of them that can
# still reach an observed flop by the end of the window

@numba.njit
def fault_cone(site, transition, op_code, op_out, op_in, flop_ppi, flop_d, clocked, first, observed, space):
    frames = clocked.shape[0]
    flops = flop_ppi.shape[0]
    ops = op_code.shape[0]
    reach = np.zeros((frames, space), dtype=np.bool_)
    differs = np.zeros(flops, dtype=np.bool_)
    for frame in range(frames):
        for flop in range(flops):
            if differs[flop]:
                reach[frame, flop_ppi[flop]] = True
        for op in range(ops):
            out = op_out[op]
            if out == site:
                reach[frame, out] = True
                continue
            for pin in range(4):
                if reach[frame, op_in[op, pin]]:
                    reach[frame, out] = True
                    break
        for flop in range(flops):
            if clocked[frame, flop]:
                differs[flop] = reach[frame, flop_d[flop]]

    need = np.zeros((frames, space), dtype=np.bool_)
    wanted = differs & observed
    ends = np.flatnonzero(wanted)
    for frame in range(frames - 1, -1, -1):
        for flop in range(flops):
            if not wanted[flop]:
                continue
            line = flop_d[flop] if clocked[frame, flop] else flop_ppi[flop]
            if reach[frame, line]:
                need[frame, line] = True
        for op in range(ops - 1, -1, -1):
            out = op_out[op]
            if not need[frame, out]:
                continue
            for pin in range(4):
                line = op_in[op, pin]
                if reach[frame, line]:
                    need[frame, line] = True
            if out == site and transition:
                for earlier in range(first[frame], frame):
                    need[earlier, out] = True
        for flop in range(flops):
            wanted[flop] = need[frame, flop_ppi[flop]]
    return reach, need, ends


@numba.njit
def fault_literals(site, kind, need, literal, op_code, op_out, op_in, flop_ppi, flop_d, clocked, first,
                   first_var):
    """Faulty-frame literals on the needed lines, with the gates that define the new variables.

    Gate rows are (code, out, a, b, c). Code -1 is an AND of the site's natural
    values and code -2 an OR of them, for a transition fault, with the frames
    in a to b - 1 of the natural array.
    """
    frames = literal.shape[0]
    flops = flop_ppi.shape[0]
    faulty = literal.copy()
    natural = np.zeros(frames, dtype=np.int64)
    gates = np.zeros((16, 5), dtype=np.int64)
    count = 0
    next_var = first_var
    state = np.empty(flops, dtype=np.int64)
    for flop in range(flops):
        state[flop] = literal[0, flop_ppi[flop]]
    for frame in range(frames):
        row = faulty[frame]
        good = literal[frame]
        for flop in range(flops):
            row[flop_ppi[flop]] = state[flop]
        for op in range(op_code.shape[0]):
            out = op_out[op]
            if not need[frame, out]:
                continue
            code = op_code[op]
            a, b, c = row[op_in[op, 0]], row[op_in[op, 1]], row[op_in[op, 2]]
            if count + 2 >= gates.shape[0]:
                grown = np.zeros((2 * gates.shape[0], 5), dtype=np.int64)
                grown[:count] = gates[:count]
                gates = grown
            if code == BUF1:
                value = a
            elif code == INV1:
                value = -a
            elif out == site and a == good[op_in[op, 0]] and b == good[op_in[op, 1]] and c == good[op_in[op, 2]]:
                value = good[out]
            else:
                value = next_var
                next_var += 1
                gates[count] = (code, value, a, b, c)
                count += 1
            if out != site:
                row[out] = value
                continue
            natural[frame] = value
            if kind == SA0:
                row[out] = -TRUE
            elif kind == SA1:
                row[out] = TRUE
            elif first[frame] == frame:
                row[out] = value
            else:
                row[out] = next_var
                gates[count] = (-1 if kind == STR else -2, next_var, first[frame], frame + 1, 0)
                count += 1
                next_var += 1
        for flop in range(flops):
            if clocked[frame, flop]:
                state[flop] = row[flop_d[flop]]
    return faulty, state, natural, gates[:count], next_var


def gate_clauses(codes, out, a, b, c):
    """CNF of two-input gates and multiplexers, out being the literal of the gate's output line."""
    clauses = []
    for group, rows in ((AND2, ((-1, 0, 1, 0), (-1, 0, 0, 1), (1, 0, -1, -1))),
                        (NAND2, ((1, 0, 1, 0), (1, 0, 0, 1), (-1, 0, -1, -1))),
                        (OR2, ((1, 0, -1, 0), (1, 0, 0, -1), (-1, 0, 1, 1))),
                        (NOR2, ((-1, 0, -1, 0), (-1, 0, 0, -1), (1, 0, 1, 1))),
                        (XOR2, ((-1, 0, 1, 1), (-1, 0, -1, -1), (1, 0, -1, 1), (1, 0, 1, -1))),
                        (XNOR2, ((1, 0, 1, 1), (1, 0, -1, -1), (-1, 0, -1, 1), (-1, 0, 1, -1))),
                        (MUX21, ((1, 1, -1, 0), (-1, 1, 1, 0), (1, -1, 0, -1), (-1, -1, 0, 1)))):
        pick = codes == group
        if not pick.any():
            continue
        y, s, first, second = out[pick], c[pick], a[pick], b[pick]
        if group == MUX21:
            # Rows are (y, s, a, b): s low selects a, s high selects b
            for sign_y, sign_s, sign_a, sign_b in rows:
                columns = [sign_y * y, sign_s * s]
                columns.append(sign_a * first if sign_a else sign_b * second)
                clauses.extend(np.stack(columns, axis=1).tolist())
            continue
        for sign_y, _, sign_a, sign_b in rows:
            columns = [sign_y * y]
            if sign_a:
                columns.append(sign_a * first)
            if sign_b:
                columns.append(sign_b * second)
            clauses.extend(np.stack(columns, axis=1).tolist())
    unknown = set(np.unique(codes).tolist()) - {AND2, NAND2, OR2, NOR2, XOR2, XNOR2, MUX21}
    if unknown:
        raise ValueError(f'no clauses for gate codes {sorted(unknown)}')
    return clauses


# Three-valued frames of the good and the faulty circuit, 64 care sets at once.
# A line is 1 in the lanes of its one rail, 0 in those of its zero rail and X
# in the others.

@numba.njit(inline='always')
def evaluate3(code, a1, a0, b1, b0, s1, s0):
    if code == BUF1:
        return a1, a0
    if code == INV1:
        return a0, a1
    if code == AND2:
        return a1 & b1, a0 | b0
    if code == NAND2:
        return a0 | b0, a1 & b1
    if code == OR2:
        return a1 | b1, a0 & b0
    if code == NOR2:
        return a0 & b0, a1 | b1
    if code == XOR2:
        return (a1 & b0) | (a0 & b1), (a1 & b1) | (a0 & b0)
    if code == XNOR2:
        return (a1 & b1) | (a0 & b0), (a1 & b0) | (a0 & b1)
    # Multiplexer, s low selects a
    return (s0 & a1) | (s1 & b1) | (a1 & b1), (s0 & a0) | (s1 & b0) | (a0 & b0)


@numba.njit
def detect3(load1, load0, base1, base0, site, kind, reach, op_code, op_out, op_in, flop_ppi, flop_d, clocked,
            first, observed):
    """Lanes in which the fault is detected whatever the X flops and inputs hold."""
    frames = clocked.shape[0]
    flops = flop_ppi.shape[0]
    space = base1.shape[0]
    good1, good0 = base1.copy(), base0.copy()
    bad1, bad0 = base1.copy(), base0.copy()
    state_good1, state_good0 = load1.copy(), load0.copy()
    state_bad1, state_bad0 = load1.copy(), load0.copy()
    natural1 = np.zeros(frames, dtype=np.uint64)
    natural0 = np.zeros(frames, dtype=np.uint64)
    ones = ~np.uint64(0)
    for frame in range(frames):
        for flop in range(flops):
            line = flop_ppi[flop]
            good1[line], good0[line] = state_good1[flop], state_good0[flop]
            bad1[line], bad0[line] = state_bad1[flop], state_bad0[flop]
        for op in range(op_code.shape[0]):
            code = op_code[op]
            out = op_out[op]
            i0, i1, i2 = op_in[op, 0], op_in[op, 1], op_in[op, 2]
            one, zero = evaluate3(code, good1[i0], good0[i0], good1[i1], good0[i1], good1[i2], good0[i2])
            good1[out], good0[out] = one, zero
            if not reach[frame, out]:
                bad1[out], bad0[out] = one, zero
                continue
            one, zero = evaluate3(code, bad1[i0], bad0[i0], bad1[i1], bad0[i1], bad1[i2], bad0[i2])
            if out == site:
                natural1[frame], natural0[frame] = one, zero
                if kind == SA0:
                    one, zero = np.uint64(0), ones
                elif kind == SA1:
                    one, zero = ones, np.uint64(0)
                else:
                    for earlier in range(first[frame], frame):
                        if kind == STR:
                            one &= natural1[earlier]
                            zero |= natural0[earlier]
                        else:
                            one |= natural1[earlier]
                            zero &= natural0[earlier]
            bad1[out], bad0[out] = one, zero
        for flop in range(flops):
            if clocked[frame, flop]:
                line = flop_d[flop]
                state_good1[flop], state_good0[flop] = good1[line], good0[line]
                state_bad1[flop], state_bad0[flop] = bad1[line], bad0[line]
    lanes = np.uint64(0)
    for flop in range(flops):
        if observed[flop]:
            lanes |= (state_good1[flop] & state_bad0[flop]) | (state_good0[flop] & state_bad1[flop])
    return lanes


@numba.njit
def load_support(need, op_code, op_out, op_in, flop_ppi, flop_d, clocked):
    """Flops whose load can reach a needed line of any frame."""
    frames = clocked.shape[0]
    flops = flop_ppi.shape[0]
    space = need.shape[1]
    mark = np.zeros(space, dtype=np.bool_)
    wanted = np.zeros(flops, dtype=np.bool_)
    for frame in range(frames - 1, -1, -1):
        mark[:] = False
        for line in range(space):
            if need[frame, line]:
                mark[line] = True
        for flop in range(flops):
            if wanted[flop]:
                mark[flop_d[flop] if clocked[frame, flop] else flop_ppi[flop]] = True
        for op in range(op_code.shape[0] - 1, -1, -1):
            if mark[op_out[op]]:
                for pin in range(4):
                    mark[op_in[op, pin]] = True
        for flop in range(flops):
            wanted[flop] = mark[flop_ppi[flop]]
    return wanted


class CubeGenerator:
    """Finds a cube for one fault at a time over one capture window and one set of held inputs."""

    def __init__(self, netlist, window, inputs, observed, frames, conflicts=2000, solver='cd19',
                 rebuild_vars=3_000_000):
        self.netlist = netlist
        self.observed = np.asarray(observed, dtype=np.bool_)
        self.conflicts = conflicts
        self.solver_name = solver
        self.rebuild_vars = rebuild_vars

        # The SAT frames are the first edges of the window, and the check of a
        # cube runs over the whole window
        clock_a, clock_b, first = fault.frame_tables(window)
        self.window_first = first
        self.window_clocked = np.stack([np.where(netlist.flop_domain == 0, clock_a[frame],
                                                 clock_b[frame]).astype(np.bool_) for frame in range(len(window))])
        self.first = first[:frames].copy()
        self.clocked = self.window_clocked[:frames].copy()

        # Held inputs: X inputs read 0 in the SAT frames, as in the flow's simulation
        base = np.zeros(netlist.space, dtype=np.int64)
        base[netlist.zero] = -TRUE
        self.base1 = np.zeros(netlist.space, dtype=np.uint64)
        self.base0 = np.zeros(netlist.space, dtype=np.uint64)
        self.base0[netlist.zero] = ALL_LANES
        for name, index in netlist.pi_index.items():
            line = netlist.sim.ppi_offset + index
            held = inputs[name]
            base[line] = TRUE if held == 1 else -TRUE
            if held == 1:
                self.base1[line] = ALL_LANES
            elif held == 0:
                self.base0[line] = ALL_LANES
        self.literal, self.good_vars = good_literals(netlist.op_code, netlist.op_out, netlist.op_in,
                                                     netlist.flop_ppi, netlist.flop_d, self.clocked, base,
                                                     FIRST_LOAD_VAR + netlist.flop_count)
        started = time.time()
        self.good_clauses = [[TRUE]]
        gates = np.flatnonzero((netlist.op_code != BUF1) & (netlist.op_code != INV1))
        for frame in range(frames):
            row = self.literal[frame]
            ins = row[netlist.op_in[gates]]
            self.good_clauses.extend(gate_clauses(netlist.op_code[gates], row[netlist.op_out[gates]],
                                                  ins[:, 0], ins[:, 1], ins[:, 2]))
        self.build_time = time.time() - started
        self.solver = None
        self.stats = dict(solved=0, conflicts_limited=0, robust_failed=0)

    def new_solver(self):
        if self.solver is not None:
            self.solver.delete()
        self.solver = Solver(name=self.solver_name, bootstrap_with=self.good_clauses)
        self.next_var = self.good_vars

    def cone(self, line, kind):
        netlist = self.netlist
        return fault_cone(line, kind >= STR, netlist.op_code, netlist.op_out, netlist.op_in, netlist.flop_ppi,
                          netlist.flop_d, self.clocked, self.first, self.observed, netlist.space)

    def target(self, line, kind):
        """(outcome, {flop: value}) for one fault. The cube detects the fault for any fill."""
        if self.solver is None or self.next_var > self.rebuild_vars:
            self.new_solver()
        netlist = self.netlist
        _, need, ends = self.cone(line, kind)
        if len(ends) == 0:
            return UNTESTABLE, None
        _, state, natural, gates, next_var = fault_literals(
            line, kind, need, self.literal, netlist.op_code, netlist.op_out, netlist.op_in, netlist.flop_ppi,
            netlist.flop_d, self.clocked, self.first, self.next_var)
        clauses = []
        two_input = gates[gates[:, 0] >= 0]
        if len(two_input):
            clauses = gate_clauses(two_input[:, 0], two_input[:, 1], two_input[:, 2], two_input[:, 3],
                                   two_input[:, 4])
        for code, out, start, stop, _ in gates[gates[:, 0] < 0].tolist():
            terms = [int(natural[frame]) for frame in range(start, stop)]
            if code == -1:
                clauses.extend([-out, term] for term in terms)
                clauses.append([out] + [-term for term in terms])
            else:
                clauses.extend([out, -term] for term in terms)
                clauses.append([-out] + terms)

        # Detection: an observed flop whose end state differs
        good_end = self.end_state()
        differences = []
        for flop in ends.tolist():
            good, bad = int(good_end[flop]), int(state[flop])
            if good == bad:
                continue
            if good == -bad:
                differences = None
                break
            clauses.append([-next_var, good, bad])
            clauses.append([-next_var, -good, -bad])
            differences.append(next_var)
            next_var += 1
        activation = next_var
        next_var += 1
        self.next_var = next_var
        if differences == []:
            return UNTESTABLE, None
        for clause in clauses:
            self.solver.add_clause(clause)
        if differences is not None:
            self.solver.add_clause([-activation] + differences)
        self.solver.conf_budget(self.conflicts)
        answer = self.solver.solve_limited(assumptions=[activation])
        if answer is None:
            self.solver.add_clause([-activation])
            self.stats['conflicts_limited'] += 1
            return GIVEN_UP, 'conflicts'
        if not answer:
            self.solver.add_clause([-activation])
            return UNTESTABLE, None
        model = self.solver.get_model()
        self.solver.add_clause([-activation])
        self.stats['solved'] += 1
        loads = np.array(model[FIRST_LOAD_VAR - 1:FIRST_LOAD_VAR - 1 + netlist.flop_count]) > 0
        cube = self.minimize(line, kind, need, loads)
        if cube is None:
            self.stats['robust_failed'] += 1
            return GIVEN_UP, 'not robust'
        return DETECTED, cube

    def end_state(self):
        netlist = self.netlist
        last = len(self.clocked) - 1
        row = self.literal[last]
        return np.where(self.clocked[last], row[netlist.flop_d], row[netlist.flop_ppi])

    def detects(self, line, kind, reach, ones, zeros):
        netlist = self.netlist
        return detect3(ones, zeros, self.base1, self.base0, line, kind, reach, netlist.op_code, netlist.op_out,
                       netlist.op_in, netlist.flop_ppi, netlist.flop_d, self.window_clocked, self.window_first,
                       self.observed)

    def minimize(self, line, kind, need, loads):
        """Drops load bits while the fault stays detected with X on every dropped flop.

        Lane j of a check drops the next j + 1 candidates, so one check either
        drops 64 candidates or finds the one to keep.
        """
        netlist = self.netlist
        reach, _, _ = fault_cone(line, kind >= STR, netlist.op_code, netlist.op_out, netlist.op_in,
                                 netlist.flop_ppi, netlist.flop_d, self.window_clocked, self.window_first,
                                 self.observed, netlist.space)
        support = load_support(need, netlist.op_code, netlist.op_out, netlist.op_in, netlist.flop_ppi,
                               netlist.flop_d, self.clocked)
        care = support.copy()
        ones = np.where(care & loads, ALL_LANES, np.uint64(0))
        zeros = np.where(care & ~loads, ALL_LANES, np.uint64(0))
        if not self.detects(line, kind, reach, ones, zeros) & np.uint64(1):
            ones = np.where(loads, ALL_LANES, np.uint64(0))
            zeros = np.where(loads, np.uint64(0), ALL_LANES)
            if not self.detects(line, kind, reach, ones, zeros) & np.uint64(1):
                return None
            care[:] = True
        candidates = np.flatnonzero(care)
        np.random.default_rng(line * 4 + kind).shuffle(candidates)
        position = 0
        while position < len(candidates):
            block = candidates[position:position + 64]
            trial_ones, trial_zeros = ones.copy(), zeros.copy()
            for index, flop in enumerate(block.tolist()):
                keep = np.uint64((1 << index) - 1)
                trial_ones[flop] &= keep
                trial_zeros[flop] &= keep
            lanes = int(self.detects(line, kind, reach, trial_ones, trial_zeros))
            failing = (~lanes) & ((1 << len(block)) - 1)
            if failing == 0:
                drop, position = block, position + len(block)
            else:
                lane = (failing & -failing).bit_length() - 1
                drop, position = block[:lane], position + lane + 1
            ones[drop] = 0
            zeros[drop] = 0
            care[drop] = False
        return {int(flop): bool(loads[flop]) for flop in np.flatnonzero(care)}


# Packing and the top-up interval of the flow

class Packer:
    """First-fit merging of compatible cubes into at most a given number of patterns."""

    def __init__(self, patterns, care_limit):
        self.limit = patterns
        self.care_limit = care_limit
        self.bits = []
        self.members = []

    def add(self, cube, number):
        if len(cube) > self.care_limit:
            return False
        for bits, members in zip(self.bits, self.members):
            if len(bits) + len(cube) > self.care_limit and len(set(bits) | set(cube)) > self.care_limit:
                continue
            if any(bits.get(position, value) != value for position, value in cube.items()):
                continue
            bits.update(cube)
            members.append(number)
            return True
        if len(self.bits) == self.limit:
            return False
        self.bits.append(dict(cube))
        self.members.append([number])
        return True


def fill_loads(netlist, cubes, rng):
    """Packed loads of 256 patterns, pattern n holding cube n mod len(cubes) and random bits elsewhere."""
    lanes = fault.PATTERNS_PER_INTERVAL
    bits = rng.integers(0, 2, size=(netlist.flop_count, lanes), dtype=np.uint8)
    for lane in range(lanes):
        cube = cubes[lane % len(cubes)]
        flops = np.fromiter(cube.keys(), dtype=np.int64, count=len(cube))
        bits[flops, lane] = np.fromiter(cube.values(), dtype=np.uint8, count=len(cube))
    return np.packbits(bits, axis=1, bitorder='little')


def simulate_loads(netlist, lists, loaded, window, inputs, observed, candidates):
    """Faults among candidates ({list name: fault indices}) that these loads detect."""
    good, _ = fault.good_frames(netlist, loaded, window, inputs)
    clock_a, clock_b, first = fault.frame_tables(window)
    found = {}
    for name, indices in candidates.items():
        entry = lists[name]
        hits = np.zeros(len(indices), dtype=bool)
        if len(indices):
            fault.simulate_faults(entry['lines'][indices], entry['kinds'][indices], np.ones(len(indices), dtype=bool),
                                  good, *fault.kernel_tables(netlist), clock_a, clock_b, first, netlist.zero,
                                  observed, hits)
        found[name] = indices[hits]
    return found


def generate(netlist, lists, window, inputs, observed, chain_of, position_of, options, log):
    """Cubes for the faults left undetected, each fault ending detected, untestable or given up."""
    started = time.time()
    rng = np.random.default_rng(options.seed)
    targets = []
    for name, entry in lists.items():
        chosen = entry['chosen']
        for index in chosen[~entry['detected'][chosen]].tolist():
            targets.append((name, index))
    order = rng.permutation(len(targets))
    outcome = {target: None for target in targets}
    reason = {}
    generators = {}
    packer = Packer(options.topup_patterns, options.topup_care)
    cubes, pending, simulated = [], [], 0
    log(f'top-up targets: ' + ', '.join(f'{name} {sum(1 for target in targets if target[0] == name)}'
                                         for name in lists) + ' left undetected by the pseudo-random intervals')

    def drop_by_simulation():
        nonlocal pending, simulated
        if not pending:
            return
        open_faults = {name: np.array([index for (list_name, index), state in outcome.items()
                                       if list_name == name and state is None], dtype=np.int64) for name in lists}
        # A fault counts only when three fills of the cubes' free bits all detect it
        found = None
        for _ in range(3):
            hits = simulate_loads(netlist, lists, fill_loads(netlist, pending, rng), window, inputs, observed,
                                  open_faults)
            found = hits if found is None else {name: np.intersect1d(found[name], hits[name]) for name in hits}
            open_faults = found
        for name, indices in found.items():
            for index in indices.tolist():
                outcome[(name, index)] = 'simulated'
        simulated += len(pending)
        pending = []

    stop = None
    for position in order.tolist():
        target = targets[position]
        if outcome[target] is not None:
            continue
        if time.time() - started > options.topup_time:
            stop = 'time limit'
            break
        name, index = target
        entry = lists[name]
        line, kind = int(entry['lines'][index]), int(entry['kinds'][index])
        frames = 3 if kind >= STR else 2
        if frames not in generators:
            generators[frames] = CubeGenerator(netlist, window, inputs, observed, frames, options.topup_conflicts)
        result, cube = generators[frames].target(line, kind)
        if result != DETECTED:
            outcome[target] = result
            if result == GIVEN_UP:
                reason[target] = cube
            continue
        if not packer.add(cube, len(cubes)):
            if len(cube) > options.topup_care:
                outcome[target], reason[target] = GIVEN_UP, 'cube too large'
                continue
            outcome[target], reason[target] = GIVEN_UP, 'patterns full'
            stop = 'patterns full'
            break
        outcome[target] = DETECTED
        cubes.append((target, cube))
        pending.append(cube)
        if len(pending) == options.topup_batch:
            drop_by_simulation()
            log(f'  {len(cubes)} cubes in {len(packer.bits)} patterns, '
                f'{sum(1 for state in outcome.values() if state is not None)} of {len(targets)} targets settled '
                f'({time.time() - started:.0f} s)')
    drop_by_simulation()
    for target, state in outcome.items():
        if state is None:
            outcome[target], reason[target] = GIVEN_UP, stop or 'time limit'

    for name in lists:
        mine = [target for target in targets if target[0] == name]
        counts = {state: sum(1 for target in mine if outcome[target] == state)
                  for state in (DETECTED, 'simulated', UNTESTABLE, GIVEN_UP)}
        reasons = {}
        for target in mine:
            if outcome[target] == GIVEN_UP:
                reasons[reason[target]] = reasons.get(reason[target], 0) + 1
        log(f'top-up {name}: {len(mine)} targets, {counts[DETECTED]} detected by their own cube, '
            f'{counts["simulated"]} by fault simulation of another cube, {counts[UNTESTABLE]} proved untestable '
            f'in the top-up interval, {counts[GIVEN_UP]} given up (' +
            ', '.join(f'{count} {why}' for why, count in sorted(reasons.items())) + ')')
    care = [len(bits) for bits in packer.bits]
    log(f'top-up cubes: {len(cubes)} packed into {len(packer.bits)} patterns, care bits per pattern '
        f'{min(care, default=0)} to {max(care, default=0)}, mean {np.mean(care) if care else 0:.1f} '
        f'({time.time() - started:.0f} s)')
    patterns = [[(int(chain_of[flop]), int(position_of[flop]), int(value)) for flop, value in bits.items()]
                for bits in packer.bits]
    return patterns, packer.members, cubes, outcome


def encode(dumper, work, patterns, shift_len, fill_seed):
    path = f'{work}/topup_cubes.txt'
    with open(path, 'w') as out:
        for bits in patterns:
            out.write(' '.join(f'{chain} {flop} {value}' for chain, flop, value in sorted(bits)) + '\n')
    subprocess.run([dumper, 'encode', path, str(fault.PATTERNS_PER_INTERVAL), str(shift_len), str(fill_seed),
                    f'{work}/topup_stream.txt'], check=True)
    fields = {}
    with open(f'{work}/topup_stream.txt') as listing:
        for line in listing:
            words = line.split()
            fields[words[0]] = words[1:]
    return dict(seed=int(fields['seed'][0], 16), channels=int(fields['channels'][0]),
                patterns=int(fields['patterns'][0]), left_out=[int(word) for word in fields['left_out']],
                misses=int(fields['misses'][0]), stream=[int(word, 16) for word in fields['stream']])
