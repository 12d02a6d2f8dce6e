Reference partition and fault coverage
======================================

The coverage targets of the block are measured on a partition of our own, a
small processor partition of 7,854 scan flops in two clock domains, under
exactly the patterns that a default BIST run applies. The partition lives in
``dv/refpart/`` and is not part of the shipped build. Yosys maps it to simple
gates, kyupy reads that netlist, and ``make fault-coverage`` simulates every
fault of the collapsed stuck-at and transition fault lists over the 16
intervals of 256 patterns.

The partition
-------------

The partition is written the way such logic normally is. It has no test
points, its storage is plain flops with enables, and nothing was changed to
make it easier to test. Its top level is ``uvl_rp_top``. It has no testbench
in the repository, because only its netlist enters the coverage figures. The
arithmetic unit was checked once, in a scratch simulation, against
floating-point products, quotients and roots of random operands, and nothing
else of its function was run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Domain
     - Flops
     - Contents
   * - ``uvl_rp_fetch``
     - A
     - 1,818
     - program counter, one outstanding fetch, a 4-entry fetch queue and a
       32-entry branch target buffer with 10-bit partial tags
   * - ``uvl_rp_decode``, ``uvl_rp_core``
     - A
     - 331
     - decode, hazard checks and bypass, the execute, memory and write-back
       stage registers, a scoreboard for the arithmetic units and a trace port
   * - ``uvl_rp_regfile``
     - A
     - 992
     - 31 registers of 32 bits, two read ports and one write port
   * - ``uvl_rp_alu``
     - A
     - 0
     - add, subtract, logic, barrel shifter, compares, leading-zero count
   * - ``uvl_rp_mds`` (two)
     - A
     - 566
     - the combined radix-2 multiply, divide and square-root unit
   * - ``uvl_rp_csr``, ``uvl_rp_mpu``
     - A
     - 1,251
     - status, trap and scratch registers, 64-bit cycle and retired counters,
       and 16 protection regions checked against every data access
   * - ``uvl_rp_lsu``
     - A
     - 377
     - memory stage with a 4-entry store buffer, load forwarding and the load
       port
   * - ``uvl_rp_bridge``
     - A and B
     - 274 and 146
     - request queue (written in A, read in B) and response queue (written in
       B, read in A)
   * - ``uvl_rp_busif``
     - B
     - 211
     - one transaction at a time from the bridge or the DMA to the local
       registers or the registered external bus
   * - ``uvl_rp_periph`` with ``uvl_rp_timer``, ``uvl_rp_crc``,
       ``uvl_rp_irq``, ``uvl_rp_dma``
     - B
     - 1,888
     - 16 scratch words, two prescaled timers, a CRC-32 engine, the interrupt
       controller with four asynchronous lines, a word-copy DMA and a 32-entry
       bus trace

The flop counts come from the Yosys netlist, 5,609 in domain A and 2,245 in
domain B. Yosys names a flop after the net it drives, so a few stage
registers are counted with the unit whose port names them.

Domain A runs at 320 MHz and domain B at 160 MHz from the same source, so
every ``clk_b`` edge is a ``clk_a`` edge. The paths between the domains are
ordinary timed paths. The bridge queues read the other side's pointer and
storage directly, and the interrupt level from domain B goes straight into
the trap logic of domain A.

The arithmetic unit follows the combined radix-2 algorithms of "Verification
of hardware combining multiplication, division and square root" (Walter),
sections 3 and 4. One digit in {-1, 0, 1} is chosen per cycle from a
two-fraction-bit estimate of the carry-save residual, and the digits are
converted on the fly into the result and the result minus one unit in the
last place, with the one-hot position register the paper calls for. A
product needs X below 1/2 and Y normalized, a quotient X below 1/2 and Y in
[1/2, 1), and a root X in [1/4, 1), with the first root digit forced to 1.
The residual keeps three integer bits, which covers the bound ``|W| <= 1``
of the paper's corollary after doubling and adding. A final carry-propagate add of
the residual picks the result or the result minus one for division and root.

Test conditions
---------------

During a BIST run the partition is quiesced and clamped, so the flow holds
its inputs as follows and never observes its outputs.

.. list-table::
   :header-rows: 1

   * - Input
     - Value during the test
   * - ``rst_a_n``, ``rst_b_n``
     - 1 (the partition reset is applied only at the handoff)
   * - ``irq_async[3:0]``
     - X, because the lines come from outside the quiesced ports
   * - every other input
     - 0, held by the isolation at the partition boundary

Scan stitching follows the block: all 512 chains, each in one domain, at the
shortest shift length that fits, which is 16. Each domain gets chains in
proportion to its flops (366 in domain A, 146 in domain B), so 174 chains
have 16 flops and 338 have 15. Flops are taken per domain in natural name
order and cut into equal chains. By default stitched chain ``j`` is connected
to block chain ``64*(j mod 8) + j div 8`` (interleaved order), and with
``--chain-order sequential`` to block chain ``j`` (plain name order), so that
registers in name order lie on consecutive block chains. Position 0 of a chain is the flop next to its scan
input and the last position drives ``chain_so``. The flow writes the chain map to ``build/fault/chains.txt`` and
each chain's domain and length to ``build/fault/chain_domains.txt``. The
netlist keeps plain flops, so the scan multiplexers and their faults are not
modelled. A flop with an asynchronous reset is modelled as a gate on D, which
puts the reset pins into the fault list.

Patterns
--------

The 16 interval records (seed, capture setting, mask and ``LOW_TOGGLE`` 0)
are written into an OTP image by the reference model's ``build_image`` and
read back with ``record_from_words``, and the chain loads come from the
model's ``ring_step`` and ``phase_shift`` in the small dumper
``dv/fault/fault_patterns.cpp``. Pattern ``n`` of interval ``i`` uses the ring
states ``n*L`` to ``n*L+L-1`` after ``SEED_i``. The bit of shift ``k`` is
shifted in first when ``k`` is 0, so after ``L`` shifts it sits in the flop at
position ``L-1-k``. A chain of 15 flops loses the bit of shift 0 out of its
end. The self-test checks this order against its own ring generator and a
phase shifter that reads the specification's table.

The seeds are drawn with splitmix64 from a fixed start. The capture window of
each interval comes from the model's ``capture_schedule`` with ``K`` = 2 (one
partition-side scan-enable stage). The X inputs are traced structurally
through every edge of the window, and every chain that holds a flop reached by
an X at the end of the window is masked in that interval's record. A masked
chain is not observed in that interval. No X then reaches an observed flop,
so two-valued simulation is exact on every observed flop.

Fault models
------------

Faults sit on every connection of the gate netlist: each gate output, each
fanout branch and the flop outputs. Clock pins are not in the list. Stuck-at
faults are collapsed by equivalence (a branch with its stem when there is no
other branch, inverters and buffers, and the controlling value of AND, NAND,
OR and NOR with their output). Transition faults are collapsed only through
buffers, inverters and single branches.

A stuck-at fault is present at every capture edge of the window. A
transition fault delays the slow edge of its line by more than two and less
than three clk periods, so a capture edge sees the old value when the
transition was launched at most two edges earlier. The first edge of a window
comes at least three edges after the last shift, so it always sees a settled
line and only launches. Every flop captures on every pulse of its own domain,
so faults propagate through all edges of the window, across the domains in
the order that the schedule gives. A fault is detected when a flop on a chain
that is not masked in that interval holds a different value after the window.
Aliasing in the compactor and the 64-bit MISR is neglected.

A fault counts as proved undetectable when its line is tied to the stuck
value (or, for a transition, cannot switch at all) by the held inputs, or
when no path that the held inputs leave open reaches a flop that some
interval observes. Everything else is simulated, and coverage is given as
detected faults over all faults that were not proved undetectable, with the
share of all faults next to it.

Simulation
----------

kyupy 0.0.5 reads the netlist (a small cell library maps the Yosys gate
names to its primitives), levelizes it and simulates the fault-free frames
with its bit-parallel logic simulator, 256 patterns at a time. kyupy's own
fault injection re-evaluates the whole netlist for every fault, which would
take days here, so the faults are simulated by a numba kernel of ours over
kyupy's levelized operation table. It evaluates only the gates that a fault
effect reaches, frame by frame, and drops a fault once detected. Before the
first interval, the first-frame captures of sampled stuck-at faults are
compared with kyupy's own fault injection and the run stops on any
difference. The kernel, the fault lists and the proofs are also checked in CI
on two small netlists whose answers are counted by hand in
``dv/fault/fault_selftest.py``.

The whole fault list is simulated, with no sampling. ``make fault-coverage``
takes about ten minutes on eight cores, synthesis included.

Results
-------

Both targets are missed, and the miss lies in the partition. The runs below
use the phase-shifter and compactor tables of the specification, four pulses
per domain and each domain first in every other interval. The block's
patterns come within half a point of independent random chain loads in both
stitching orders, with one exception, the transition figure in plain name
order, which is discussed below. Random loads miss the targets by the same
margin as the block's patterns.

.. list-table::
   :header-rows: 1

   * - Run
     - Stuck-at
     - Transition
     - Measured by
   * - Collapsed faults
     - 167,746
     - 237,698
     -
   * - Proved undetectable
     - 8,380
     - 16,312
     -
   * - Interleaved order
     - 137,209 (86.10%)
     - 106,487 (48.10%)
     - ``make fault-coverage``
   * - Plain name order
     - 137,608 (86.35%)
     - 104,578 (47.24%)
     - ``make fault-coverage FAULT_ARGS="--chain-order sequential"``
   * - Independent random loads, interleaved order
     - 137,641 (86.37%)
     - 106,620 (48.16%)
     - ``make fault-coverage FAULT_ARGS="--loads random"``
   * - Independent random loads, plain name order
     - 136,967 (85.94%)
     - 106,897 (48.29%)
     - ``make fault-coverage FAULT_ARGS="--loads random --chain-order sequential"``
   * - Target
     - 92%
     - 80%
     -

The percentages are of the faults not proved undetectable. Of all collapsed
faults, the interleaved order detects 81.80% (stuck-at) and 44.80%
(transition). The transition figure counts every launch in the window. With
random loads the chain order only decides which random bits a chain gets, so
the two random runs are two draws of the same experiment, and they differ by
0.43 (stuck-at) and 0.13 (transition) points.

Earlier tables
~~~~~~~~~~~~~~

Earlier versions of the block gave chain ``r`` of group ``g`` the ring bits
``r``, ``r+3+2g`` and ``r+23+5g``, so neighbouring chains of a group carried
one sequence one shift apart. Registers stitched in name order onto
consecutive chains then repeated themselves, and the stitching had to
interleave the chains over the groups to come near random loads. With the
generated tables the name order gains 4.04 (stuck-at) and 1.86 (transition)
points, and the interleaved order stays where it was.

.. list-table::
   :header-rows: 1

   * - Tables and order
     - Stuck-at
     - Transition
   * - Earlier tables, plain name order
     - 131,171 (82.31%)
     - 100,460 (45.38%)
   * - Earlier tables, interleaved order
     - 137,396 (86.21%)
     - 106,521 (48.12%)
   * - Generated tables, plain name order
     - 137,608 (86.35%)
     - 104,578 (47.24%)
   * - Generated tables, interleaved order
     - 137,209 (86.10%)
     - 106,487 (48.10%)

Every row is a full run of ``make fault-coverage`` with the same capture
settings. The earlier-table rows were run before the tables changed.

Capture settings and masks
~~~~~~~~~~~~~~~~~~~~~~~~~~

The capture settings and masks that the block controls were each tried once
with the generated tables in the interleaved order, as sampled runs
(``FAULT_SAMPLE=30000``) on one common sample of 30,000 faults of each list,
so that the rows compare with each other more closely than their 95%
intervals of about 0.4 (stuck-at) and 0.6 (transition) points suggest. A
capture list gives pulses A, pulses B, ``B_FIRST`` and ``STAGGER`` per
interval, used in turn.

.. list-table::
   :header-rows: 1

   * - Setting (``fault.py`` option)
     - Masked chains per interval
     - Stuck-at, sampled
     - Transition, sampled
   * - As ``make fault-coverage`` runs, ``--captures "4,4,0,0;4,4,1,1"``
     - 3
     - 86.00%
     - 48.11%
   * - Stagger 6, ``--captures "4,4,0,6;4,4,1,6"``
     - 3 and 368 in turn
     - 83.47%
     - 44.97%
   * - Domain A first in every interval, ``--captures "4,4,0,0"``
     - 3
     - 85.94%
     - 48.07%
   * - Four settings per run, ``--captures "4,4,0,0;4,4,1,1;2,2,0,2;3,3,1,4"``
     - 3, 3, 1 and 286 in turn
     - 85.41%
     - 47.50%
   * - ``irq_async`` held at 0, so nothing is masked, ``--x-inputs``
     - 0
     - 86.01%
     - 48.52%

None of them helps, so ``make fault-coverage`` keeps its settings. With domain
B first and a stagger of 4 or more, the X of the asynchronous interrupt
lines is captured in domain B early enough to pass into the trap logic of
domain A and then through the pipeline on the remaining A pulses, and the
mask has to take out most of domain A. The masks are per chain, and the X
reaches the same flops in every pattern, so per-pattern overrides cannot
unmask more than the interval mask does. With the settings of ``make
fault-coverage`` the X costs 0.01 (stuck-at) and 0.41 (transition) points in
the sample, which is the most that a finer mask could win back.

The earlier experiments on the pulse count and the launch, run with the
earlier tables in the interleaved order, still describe the partition.

.. list-table::
   :header-rows: 1

   * - Experiment, earlier tables, interleaved order, full runs
     - Stuck-at
     - Transition
   * - One pulse per domain
     - 85.30%
     - 3.28%
   * - Two pulses per domain
     - 86.18%
     - 46.76%
   * - Three pulses per domain
     - 86.13%
     - 48.01%
   * - Four pulses per domain, as ``make fault-coverage`` runs
     - 86.21%
     - 48.12%
   * - ``irq_async`` held at 0, so nothing is masked
     - 86.26%
     - 48.45%
   * - Launches from the loaded state only
     - 86.21%
     - 42.65%

One pulse per domain launches nothing inside a domain. Counting only the
transitions launched from the loaded state, as the plain launch-on-capture
test does, gives 42.65%.

Why the targets are missed
~~~~~~~~~~~~~~~~~~~~~~~~~~

The block's patterns are not the cause. In the interleaved order they come
within 0.27 (stuck-at) and 0.06 (transition) points of random loads, and in
name order the stuck-at figure is within 0.02 points. The X masks cost little
as long as the X stays in a few chains, and the pulse count matters little
beyond two pulses per domain (see `Capture settings and masks`_).

The transition figure in name order is 0.92 points below random loads in the
interleaved order and 1.05 points below random loads in name order. The
faults it loses against the interleaved order sit mostly in the residual and
divisor registers of the arithmetic unit (``sum_q``, ``y_q``), the CRC
register and the bridge response queue, and the last two also move by
several hundred faults between the two random draws. The generated tables
have no pairwise relation between chains. Neighbouring rows share taps no
more often than random three-bit rows do, and only two neighbouring pairs
of the 511 lose rank over 16 shifts, which is the rate for any two rows.
What remains is the dependence that any 64-bit generator has: one pattern
loads 8,192 bits from 64 bits of state. Four neighbouring chains over 16
shifts give 64 load bits whose rank falls short of 64 by 2.9 on average in
name order and by 2.6 when interleaved. Random three-tap tables give 2.5 to
2.8 and random dense taps 0.8, so this is the price of three taps per chain
and not of the particular table. Which faults it costs depends on how
registers fall onto chains, as it did before the tables changed, when a
stitching that left 20 chains empty moved the transition figure by 0.7
points.
A second set of interval seeds (``--seed-base 0x1234567``), sampled on the
same 30,000 faults as `Capture settings and masks`_, shows how much of the
gap belongs to the seeds. Name order goes from 46.96% to 47.59% transition
and the interleaved order from 48.11% to 48.03%, while stuck-at stays at
86.23% and moves from 86.00% to 85.90%. The name-order gap to the
interleaved order is therefore 1.15 points with the default seeds and 0.44
points with the second set. We list the name-order transition figure as
missing the half-point margin. The interleaved order, which ``make
fault-coverage`` runs, meets it in both figures.

The bulk of the miss is in the partition. The breakdown below was taken
from the run with the earlier tables in the interleaved order, which left
21,970 stuck-at faults undetected. The interleaved run with the generated
tables leaves 22,157 (1,939 never excited, 20,218 excited but never
observed). Its list by register is led by the same registers as the list
of the earlier-table run in name order: the cones that reach many registers,
the trace and memory-stage registers, the protection regions, the branch
target buffer, the timers and the 64-bit counters. Of the 21,970, only
1,969 never see their line at the opposite value, and 20,001 are excited but
never reach an observed flop. They sit in logic that random patterns rarely
sensitize:

* 9,793 lie downstream of the 16 protection regions. A region's two 30-bit
  magnitude comparators only decide the trap when no other region allows the
  access, and a fault in a low comparator bit needs the higher bits of address
  and bound equal. The region registers themselves load only on a CSR write
  whose 12-bit address matches, and they are read back through the CSR read
  mux, which needs such an address too.
* 4,007 reach only the execute-result registers. Of these, 2,958 are on the
  data paths of the CSR read mux (2,559 of them from the region registers,
  counted above as well).
* 1,073 reach only the 64-bit cycle and retired counters and 887 only the
  timers. Their carry logic needs long runs of ones below it, and their write
  paths a decoded address.
* 893 reach only the branch target buffer entries, whose update needs a
  resolved branch at the entry's index, and whose hit needs a 10-bit partial
  tag to match.

The lists of undetected faults by the registers they reach are written to
``build/fault/stuck-at_undetected.txt`` and
``build/fault/transition_undetected.txt``.

Of the 114,865 undetected transition faults of the earlier-table run, 43,321
(42,474 of 114,899 in the interleaved run with the generated tables) never switch between a
launch and its capture in any pattern. Launch-on-capture launches from the
partition's own response to the loaded state, and about three quarters of
the flops (register file, branch target buffer, protection regions, scratch
words, bus trace, queues and CSRs) hold their value unless a decoded write or
a valid bit loads them, so their outputs and everything fed only by them
stay still. The other 71,544 switch but meet the same hard-to-sensitize logic
in the capture frame, where the state is the partition's functional
successor and less random than a scan load.

Test points on the write decodes and observation points on the comparator
outputs are the usual remedy. They are later work of the block (test points
controlled from the sequencer), so the misses stay in the README's known
issues with the best figures above, 86.35% stuck-at (plain name order) and
48.10% transition (interleaved order).

Running the flow
----------------

``make fault-coverage`` builds the dumper, synthesizes the partition
(``dv/fault/synth.tcl``), installs kyupy 0.0.5 into the Python that ``PYTHON``
names if it is missing, and runs ``dv/fault/fault.py``. Its log and the
per-register counts of undetected faults go to ``build/fault/``.
``FAULT_SAMPLE=N`` simulates a uniform sample of N faults of each list
instead and prints a 95% Wilson interval. ``FAULT_ARGS`` passes options to
``fault.py``, and ``--chain-order``, ``--captures``, ``--loads random``,
``--x-inputs``, ``--launch loaded`` and ``--seed-base`` repeat the runs
above. The plain name order, for example, is run with
``make fault-coverage FAULT_ARGS="--chain-order sequential"``. The numba
kernel takes as many threads as ``NUMBA_NUM_THREADS`` allows, and a full run
took 13 to 20 minutes with three threads on a shared machine. In CI, ``make test`` runs the self-test as ``model/fault_selftest``.
