Reference partition and fault coverage
======================================

The coverage targets of the block are measured on a partition of our own, a
small processor partition of 7,854 scan flops in two clock domains, under
exactly the patterns that a default BIST run applies. The partition lives in
``dv/refpart/`` and is not part of the shipped build. Yosys maps it to simple
gates, kyupy reads that netlist, and ``make fault-coverage`` simulates every
fault of the collapsed stuck-at and transition fault lists over the 16
intervals of 256 patterns. The partition carries test points in the 16 groups
that the block enables per interval, placed by hand under the integration
rule of the interface specification (section "Test points").

The partition
-------------

The partition is written the way such logic normally is. Its storage is
plain flops with enables, and apart from the test points below nothing was
changed to make it easier to test. The two 64-bit counters are written as
four 16-bit segments with a named carry into each, which is the same
function and gives the counter control points a net to act on. Its top level
is ``uvl_rp_top``. It has no testbench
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

Test points
-----------

The partition's top takes ``tp_en[15:0]`` and ``tp_mode`` and forms one
group enable per group, ``tp_en[g] AND tp_mode``. Every control point is one
gate on an existing net of the partition, and every observe point is one XOR
into a flop's D input with the AND of its net and the group enable.

* A control point ORs a group enable into a net to force it to 1, or ANDs the
  inverted enable into it to force it to 0.
* A load control point forces the load enable of held storage. It also reads
  ``cycle_q[0]``, the low bit of the cycle counter, so it acts only while that
  scan flop holds 1. The counter steps on every domain A edge, so the storage
  loads in some capture cycles of a window and holds in the others, and a
  transition is launched from the storage and through its hold path alike.
  The AND with ``cycle_q[0]`` is formed once per group inside the CSR unit, so
  that no new net names the flop and the name-ordered stitching keeps it where
  it was. Domain B reads the same flop, over an ordinary timed path like the
  bridge's pointer paths.
* An observe point XORs its net, ANDed with the group enable, into the D input
  of a domain A flop that loads in every cycle (``execute_operand_b_q``).

No test point adds a flop, so the chains are the same 7,854 flops. With
``tp_en`` at zero or ``tp_mode`` low, every test point passes its net through
unchanged. We checked this once with Yosys (``equiv_make``, ``equiv_simple
-seq 2``, ``equiv_status``) between the release 1.0 partition and this one
with ``tp_en`` and ``tp_mode`` tied to zero in a wrapper around both, and all
17,874 equivalence points were proved. That script is not part of the
repository.

.. list-table::
   :header-rows: 1

   * - Group
     - Kind
     - Net
     - Points
     - Reason
   * - 0
     - load control, force 1
     - ``u_regfile.register_load[31:1]``
     - 31
     - a register loads only when write-back decodes its index
   * - 1
     - load control, force 1
     - ``u_fetch.btb_load[31:0]``
     - 32
     - an entry loads only on a resolved branch at its index
   * - 1
     - control, force 1
     - ``u_fetch.tag_match``
     - 1
     - the 10-bit partial tag compare of the lookup
   * - 2
     - control, force 1
     - ``u_fetch.response_valid``
     - 1
     - the instruction port is held idle in test
   * - 2
     - load control, force 1
     - ``u_fetch.queue_load[3:0]``
     - 4
     - a fetch queue slot loads only on a response
   * - 3
     - load control, force 1
     - ``u_csr.region_load[15:0]``
     - 16
     - a region register loads only on a CSR write whose 12-bit address
       decodes it
   * - 4
     - load control, force 1
     - ``u_csr.write_status``, ``write_vector``, ``write_scratch``,
       ``write_epc``, ``write_cause``, ``write_bus_errors``
     - 6
     - the 12-bit CSR write decode
   * - 5
     - control, force 1 and force 0
     - ``u_csr.read_addr[9:8]`` to 1, ``read_addr[5:3]`` to 0
     - 5
     - the 12-bit CSR read decode. These bits have those values in every CSR
       address except the regions', so a read hits a CSR 16 times as often
   * - 6
     - control, force 1
     - ``u_csr.read_select_region``
     - 1
     - the region read decode, which needs 7 address bits
   * - 7
     - load control, force 1
     - ``u_bridge.request_load[3:0]``, ``u_bridge.response_load[3:0]``
     - 8
     - a queue slot loads only on a push at its index
   * - 8
     - control, force 1
     - ``u_busif.local_access``
     - 1
     - the compare of the one-hot bus state with ``BUS_LOCAL``. Only a local
       access writes the peripherals and captures their read data
   * - 9
     - load control, force 1
     - ``u_periph.timer_write_count[1:0]``, ``timer_write_compare[1:0]``,
       ``timer_write_control[1:0]``, ``crc_write_data``, ``dma_write[3:0]``,
       ``irq_write_clear``, ``irq_write_mask``
     - 13
     - the 7-bit peripheral register decode behind a rare local access
   * - 10
     - load control, force 1
     - ``u_periph.trace_load[31:0]``
     - 32
     - a trace entry loads only at the pointer while the trace is enabled
   * - 11
     - load control, force 1
     - ``u_periph.scratch_write[15:0]``
     - 16
     - the scratch word decode
   * - 12
     - observe
     - ``u_mpu.above_base[15:0]``, ``u_mpu.below_limit[15:0]`` into
       ``execute_operand_b_q[31:0]``
     - 32
     - a comparator output reaches the trap only when its region is enabled,
       permits the access and no other region allows it
   * - 13
     - control, force 1
     - ``u_csr.cycle_carry[3:1]``, ``u_csr.retired_carry[3:1]``, the two
       timers' ``tick``
     - 8
     - the carry into a 16-bit counter segment needs every bit below it at
       1, and a timer ticks only when its 8-bit prescale compare matches
   * - 14
     - control, force 0
     - ``u_csr.read_addr[2]``, ``read_addr[0]``
     - 2
     - narrows the CSR read decode further. Every CSR address but the
       vector's and the EPC's has both bits at 0
   * - 15
     - control, force 1
     - ``u_busif.request_ready``, ``u_busif.response_valid``
     - 2
     - the external bus is held idle in test, so a request never completes

The partition has 179 control points and 32 observe points, 211 in all, which
is 2.7% of its 7,854 flops (the limit is 3%). The two sets of 16 enable gates
(``tp_en AND tp_mode``, and that AND ``cycle_q[0]``) are shared by their
groups and are not counted as points.

Testability analysis
~~~~~~~~~~~~~~~~~~~~

``make fault-testability`` reads the netlist with kyupy and reports, without
simulating, three lists (``dv/fault/testability.py``). Signal probabilities
are computed with the COP rules for one frame from a random scan load with
the inputs held as in the test, and observabilities at the flops with the
fanout branches combined as independent.

* Held storage: every flop whose D comes from a multiplexer that feeds its own
  output back, with the probability that the select loads it.
* Random-resistant lines: lines whose one-frame stuck-at detection probability
  (the smaller of the 0 and 1 probabilities times the observability) is below
  0.001, counted by the registers they reach.
* Poorly controllable lines: lines whose probability of 0 or 1 is below 0.001.

On the partition with its test points tied off (``make fault-testability
FAULT_TP=0``), 6,086 of the 7,854 flops load with a probability below 0.1.
The largest are the branch target buffer (1,312 flops, 0.0008), the bus trace
(1,024, 0.0039), the region registers (1,008, below 0.0001), the register
file (992, 0.016), the scratch words (512, 0.001), the fetch queue (372,
0.039), the store buffer (268, 0.031) and the bridge queues (268 and 140).
Of 155,081 lines, 57,506 are random-resistant. The largest sets reach 46
registers at once (11,699, the trap and redirect logic behind the region
comparators and the CSR decodes), the execute result (8,412, mostly the CSR
read multiplexer), the bus interface response register (7,393, the
peripheral read multiplexer behind the local access), the branch target
buffer (4,032) and the region registers (3,199). The test points above were
placed at the nets that feed these sets. The undetected faults of a sampled
run, listed by the registers they reach, pointed to the same places. With the
odd intervals' word applied (``make fault-testability
TESTABILITY_ARGS="--tp-word 0x3fdb"``), the branch target buffer, the bus
trace and the register file load with a probability of 0.50 and the region
registers with 0.25, because a region loads its base or its limit.

Test-point words
~~~~~~~~~~~~~~~~

The words of the 16 interval records are fixed in ``fault.py`` and written
into record word 11.

.. list-table::
   :header-rows: 1

   * - Intervals
     - Word
     - Groups
   * - 0, 8
     - ``0x0000``
     - none
   * - 1, 3, 5, 7, 9, 11, 13, 15
     - ``0x3FDB``
     - 0, 1, 3, 4, 6 to 13
   * - 2, 6, 10, 14
     - ``0xF024``
     - 2, 5, 12, 13, 14, 15
   * - 4, 12
     - ``0xB024``
     - 2, 5, 12, 13, 15

The odd intervals load the held storage together with the paths that read it
back (the region read select and the local access), so a launch from the
storage reaches a flop. The CSR read steering, the fetch port and the bus
handshake go into the even intervals, because each of them is shadowed by a
point of the odd set (the region read select hides the other CSRs, the local
access hides the bus response, and the fetch port fills the queue with the
idle port's zero instructions, which stops the register file reads). Two
intervals have no test points, so that logic which a forced net blocks, such
as the decodes behind every control point, is tested under the partition's
own behaviour. The narrow CSR read steering leaves out the vector and the
EPC, so two even intervals run without it.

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
   * - ``tp_en[15:0]``
     - the interval's test-point word
   * - ``tp_mode``
     - 1, because the block holds it high for every capture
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
read back with ``record_from_words``. The dumper writes the test-point word
into record word 11 of the image and reads it back from there, and the flow
drives ``tp_en`` with the word read back. The chain loads come from the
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
through every edge of the window, stopped only by lines that the held inputs
and the interval's test-point word tie to a constant, and every chain that holds a flop reached by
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
interval observes. A ``tp_en`` bit counts as held only when it has the same
value in every interval's word. Everything else is simulated, and coverage is given as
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

With the test points and the words of `Test-point words`_, both targets are
met. The partition without its test points stays where release 1.0 was. Every
row below is one full run of 4,096 pseudo-random patterns over the whole
fault lists, with the interleaved chain order and the capture settings of
release 1.0. These are the figures of release 1.2, without the top-up
interval of `Top-up interval`_. With test points, ``make fault-coverage
FAULT_TOPUP=0`` was run again on this release and gave the same figures.
The run with the test points tied off was not repeated.

.. list-table::
   :header-rows: 1

   * - Run
     - Stuck-at
     - Transition
     - Measured by
   * - With test points, collapsed faults
     - 169,760
     - 237,616
     -
   * - With test points, proved undetectable
     - 8,259
     - 16,194
     -
   * - With test points, detected
     - 152,766 (94.59%)
     - 182,711 (82.52%)
     - ``make fault-coverage FAULT_TOPUP=0``
   * - Test points tied off, collapsed faults
     - 167,926
     - 237,434
     -
   * - Test points tied off, proved undetectable
     - 8,380
     - 16,312
     -
   * - Test points tied off, detected
     - 137,212 (86.00%)
     - 105,882 (47.88%)
     - ``make fault-coverage FAULT_TP=0 FAULT_TOPUP=0``
   * - Target
     - 92%
     - 80%
     -

The percentages are of the faults not proved undetectable. Of all collapsed
faults, the partition with test points detects 89.99% (stuck-at) and 76.89%
(transition). Its netlist has 45,055 cells against 45,334 with the points
tied off, because ABC maps the two differently, and 1,834 more collapsed
stuck-at and 182 more transition faults. The run with test points took 742 s
of simulation and the one without 340 s, with four numba threads on a shared
machine.

This is the first placement measured in full, so no second placement was
needed. Before it, sampled runs (``make fault-coverage FAULT_SAMPLE=30000``,
30,000 faults of each list, 95% intervals of about 0.5 points) compared the
release with earlier versions of this placement and of the words, each
sampled from its own fault list.

.. list-table::
   :header-rows: 1

   * - Variant, sampled
     - Stuck-at
     - Transition
   * - Release 1.0 partition, no test points
     - 86.00%
     - 48.11%
   * - Load points acting in every capture cycle, fetch port points in every
       interval with test points
     - 94.22%
     - 78.30%
   * - As above, with the timer tick and narrow CSR read points
     - 94.16%
     - 79.17%
   * - Load points gated by ``cycle_q[0]``, fetch port points only in the even
       intervals, as placed and measured above
     - 94.72%
     - 82.03%

Storage that loads in every capture cycle never holds, so no transition is
launched through its hold path. The gating by the cycle counter's low bit and
the move of the fetch port points together gained 2.9 transition points. The fetch port points fill the fetch queue with
the idle port's zero instructions after two cycles, which stopped the
register file reads in the intervals that load it.

Check with the test points off
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With every word zero the partition must capture exactly as it did without
test points. Three checks were run.

* The Yosys equivalence check of `Test points`_ proves the partition with
  ``tp_en`` and ``tp_mode`` tied to zero equal to the release 1.0 partition.
* ``make fault-coverage FAULT_TP=0`` above gives 86.00% stuck-at and 47.88%
  transition against 86.10% and 48.10% for release 1.0 in the same order.
  Its flops carry the names of release 1.0, so the chains, the masks (chains
  429, 498 and 511 in every interval) and the loads are those of release 1.0,
  and it has the same 8,380 and 16,312 faults proved undetectable. The
  netlist differs only by the synthesis of the segmented counters (45,334
  cells against 45,458), with 180 more collapsed stuck-at faults and 264
  fewer transition faults, which is where the 0.10 and 0.22 points go.
* A sampled run of the partition with test points and every word zero
  (``make fault-coverage FAULT_SAMPLE=30000 FAULT_ARGS="--tp-words 0"``) gave
  86.01% stuck-at and 48.46% transition, against 86.00% and 48.11% for the
  release 1.0 partition on its own sample of the same size, so both are
  inside each other's 95% intervals. One flop of that netlist is named
  differently (Yosys names the bus state bit of ``BUS_LOCAL`` after
  ``periph_valid`` only when no test point sits on that net), which moves it
  in the name-ordered stitching of domain B, while the masks stay on chains
  429, 498 and 511.

The chain loads do not depend on the words, because the dumper derives them
from the seeds alone, and every run above uses the seeds of release 1.0.

What remains undetected
~~~~~~~~~~~~~~~~~~~~~~~

The full run with test points leaves 8,735 stuck-at and 38,711 transition
faults undetected. Of the stuck-at faults, 455 are never excited and 8,280
are excited but never observed, and of the transition faults 3,700 are never
launched and 35,011 are launched but never observed. Grouped by the
registers that feed a fault's line and those it reaches within one frame,
the largest remainders are these, in faults (stuck-at, transition).

* Region comparators and the trap decision (about 2,400 and 6,800). The
  observe points catch the comparator outputs, but a fault in a low bit of a
  30-bit magnitude comparator still needs the address and the bound equal in
  every bit above it.
* Register file read multiplexers and the register index decode from the
  fetch queue (about 870 and 7,700). A transition through the read
  multiplexer needs the loaded register and the read index to line up within
  two edges.
* CSR read decode and the execute result multiplexer, fed only by the
  execute stage register (343 and 2,865). The read steering still leaves 128
  addresses, of which ten are CSRs.
* Branch target buffer lookup (about 1,480 and 2,560). The index multiplexer
  and the forced tag compare reach the program counter only when a fetch
  request is issued.
* Counters and timers (about 1,200 and 2,300). The segment carries are
  forced, but each 16-bit segment is itself a carry chain, and a timer's
  32-bit compare with ``compare_q`` is as resistant as a region comparator.
* Peripheral read multiplexer for the bus trace and scratch words (1,334
  transition), the store buffer forwarding compare (407 and 427) and the
  final add of the arithmetic units (249 and 625).

The lists by register are written to ``build/fault/stuck-at_undetected.txt``
and ``build/fault/transition_undetected.txt``.

Top-up interval
---------------

Interval 15 of the reference record set is a top-up interval (see the
interface specification, section "Deterministic top-up intervals"). Its
first ``D`` patterns are test cubes for the faults that intervals 0 to 14
leave undetected, compressed into the interval's ``SEED`` and a stream, and
its other ``256-D`` patterns are the pseudo-random tail. The interval keeps
everything else of its record: the capture setting of the odd intervals
(four pulses per domain, domain B first, stagger 1), the word ``0x3FDB`` and
its mask. The run still has 16 intervals of 256 patterns.

Cube generation
~~~~~~~~~~~~~~~

The targets are the faults of both lists that intervals 0 to 14 leave
undetected, taken in a random order (``dv/fault/cubes.py``). The window of
interval 15 has six edges (B at offset 4, A at 5, both at 6, A at 7, both at
8, B at 10). The SAT frames follow the usual tests. A stuck-at fault is
tested in one frame per domain, the first two edges, so that domain A sees
the B flops that the first edge captured. A transition fault is tested over
two frames with its launch, the first three edges, so that a transition
launched at offset 5 is captured at 6. The SAT model holds the fault-free
frames from the scan load, built once, and per fault the frames of the
faulty circuit on the lines that the fault can reach and that can still
reach an observed flop by the last SAT edge. The fault acts as in the
simulation kernel (a transition fault holds its slow value while an earlier
edge within two ``clk`` periods saw the old one). The held inputs and the
test-point inputs take interval 15's values, and the X inputs read 0, as in
the simulation, because the mask already takes out every chain that an X
reaches. The solver is CaDiCaL from python-sat, with a budget of conflicts
per fault.

The SAT frames end before the window does, and a later edge can overwrite a
fault effect. Every solution is therefore checked by a three-valued
simulation of the good and the faulty circuit over the whole window, with X
on every flop that is not a care bit and on the X inputs. Care bits are then
dropped while the check still detects the fault, 64 trials per simulation,
so a cube detects its fault whatever the solver fills in elsewhere. A care
bit names a scan cell by its block chain and its position from the scan
input, in the flow's chain order.

Each fault ends in one of three ways:

* detected, by its own cube or by the fault simulation of a batch of 64
  cubes (the flow's kernel, three random fills of the free bits, all of
  which must detect it),
* proved untestable in the top-up test, when no path reaches an observed
  flop or the SAT frames are unsatisfiable. This proof covers only the
  one-frame stuck-at and two-frame transition test of interval 15, so such a
  fault is not counted as undetectable in the coverage figures,
* given up, at one of these limits.

.. list-table::
   :header-rows: 1

   * - Limit
     - Value
     - ``fault.py`` option
   * - SAT conflicts per fault
     - 500
     - ``--topup-conflicts``
   * - Cube generation time over all faults
     - 1,500 s
     - ``--topup-time``
   * - Care bits per pattern
     - 112
     - ``--topup-care``
   * - Deterministic patterns
     - 256
     - ``--topup-patterns``

A solution that the whole-window check rejects with every flop loaded is
also given up.

Packing and encoding
~~~~~~~~~~~~~~~~~~~~

Each new cube goes into the first pattern whose care bits it does not
contradict and that stays within the care-bit limit, or opens a new
pattern. Cube generation stops when a cube fits in none of the 256
patterns. ``fault_patterns encode`` hands the patterns to the reference
model's top-up solver, which solves ``SEED`` and the stream bits together
over GF(2) and takes the smallest ``C`` of 1, 2, 4 and 8 that encodes every
pattern. A pattern that does not encode at ``C = 8`` is left out and its
cubes are counted. We do not let the solver halve such a pattern, because a
half would split the care bits of its cubes. ``D`` is the number of packed
patterns. The dumper then writes the record set with interval 15's word 12
and stream into an image of header version 0x02, reads it back, and takes
the chain loads of interval 15 from the model, so the flow simulates exactly
what the block shifts in. The loads of intervals 0 to 14 must come back
unchanged from that image, and the run stops if they do not.

A fault counts as detected only by the top-up patterns when the
deterministic patterns detect it and neither intervals 0 to 14 nor the tail
do.

Results with the top-up interval
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One full run of ``make fault-coverage`` with the limits above gave the
figures below. The cube step took 1,511 s of the run's 1,659 s, with four
numba threads on a shared machine. It found 13 cubes, which packed into 12
patterns of 39 to 97 care bits, so ``D`` is 12. The solver needed ``C = 8``
and encoded every pattern, and the stream costs 24 OTP words besides the
record's word 12.

.. list-table::
   :header-rows: 1

   * - Faults
     - Stuck-at
     - Transition
     - Measured by
   * - Left undetected by intervals 0 to 14 (targets)
     - 8,978
     - 39,760
     - ``make fault-coverage``
   * - Detected by their own cube
     - 9
     - 4
     - ``make fault-coverage``
   * - Detected by the fault simulation of another cube
     - 867
     - 503
     - ``make fault-coverage``
   * - Proved untestable in the top-up test
     - 39
     - 53
     - ``make fault-coverage``
   * - Given up at the conflict budget
     - 106
     - 662
     - ``make fault-coverage``
   * - Given up as not robust over the whole window
     - 5
     - 3
     - ``make fault-coverage``
   * - Given up with a cube above the care-bit limit
     - 6
     - 1
     - ``make fault-coverage``
   * - Given up at the time limit, never targeted
     - 7,946
     - 38,534
     - ``make fault-coverage``
   * - Detected only by the top-up patterns
     - 508
     - 155
     - ``make fault-coverage``
   * - Detected, with the top-up interval
     - 153,212 (94.87%)
     - 182,520 (82.43%)
     - ``make fault-coverage``
   * - Detected, interval 15 pseudo-random
     - 152,766 (94.59%)
     - 182,711 (82.52%)
     - ``make fault-coverage FAULT_TOPUP=0``
   * - Target
     - 92%
     - 80%
     -

Both targets stay met. The stuck-at figure gains 446 faults (639 gained, 193
lost), and the transition figure loses 191 (734 gained, 925 lost). The loss
comes from the tail. It starts from the ring state that the last
deterministic slot leaves, after a new ``SEED``, so its 244 patterns are a
different pseudo-random draw from the 256 patterns that interval 15 loads
without the top-up, and the faults that only those patterns detected are
lost.

The generator settles few faults within its limits. Most targets are never
tried before the time limit, because a SAT call on the shared model of the
fault-free frames takes about a second and one that reaches its conflict
budget several. The fault simulation of the cubes also overstates what the
block's patterns detect. Of the 876 stuck-at and 507 transition faults that
a cube was found or simulated for, 352 and 351 are missed by the encoded
patterns, because a random fill of the free bits is not the solver's fill.
Only the last two rows above come from the loads that the block shifts in.

Release 1.0 without test points
-------------------------------

Release 1.0 missed both targets, and the miss lay in the partition. The runs
below were measured on the partition of that release, before it had test
points, with the make targets given in the tables as they stood then. On the
current partition the same runs take ``FAULT_TP=0``. They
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

Why release 1.0 missed the targets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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

Test points on the write decodes and load enables and observation points on
the comparator outputs are the usual remedy, and `Test points`_ places them.

Running the flow
----------------

``make fault-coverage`` builds the dumper, synthesizes the partition
(``dv/fault/synth.tcl``), installs kyupy 0.0.5, python-sat 1.8.dev30 and
numba into the Python that ``PYTHON`` names if they are missing, and runs
``dv/fault/fault.py``. ``FAULT_TOPUP=0`` (``--no-topup``) keeps interval 15
pseudo-random, as in release 1.2, and writes to ``build/fault/no-topup/``. Its log
and the per-register counts of undetected faults go to ``build/fault/``.
``FAULT_TP=0`` makes ``tp_en`` and ``tp_mode`` internal nets tied to zero
before synthesis (``REFPART_TIE`` in ``synth.tcl``), so that Yosys removes the
test points, and writes to ``build/fault/reference/``. ``--tp-words`` in
``FAULT_ARGS`` replaces the words of the records, used in turn (``--tp-words
0`` for all zero). ``make fault-testability`` writes the testability report to
``build/fault/testability.txt`` and takes ``FAULT_TP`` and
``TESTABILITY_ARGS`` (``--tp-word`` to apply one word with ``tp_mode`` high).
``FAULT_SAMPLE=N`` simulates a uniform sample of N faults of each list
instead and prints a 95% Wilson interval. ``FAULT_ARGS`` passes options to
``fault.py``, and ``--chain-order``, ``--captures``, ``--loads random``,
``--x-inputs``, ``--launch loaded`` and ``--seed-base`` repeat the runs
above. The plain name order, for example, is run with
``make fault-coverage FAULT_ARGS="--chain-order sequential"``. The numba
kernel takes as many threads as ``NUMBA_NUM_THREADS`` allows, and a full run
took 13 to 20 minutes with three threads on a shared machine before the test
points and about 12.5 minutes (742 s) with four threads after them. On this
release the run without the top-up interval took 214 s with two threads, and
the run with it 1,659 s with four, most of it in the cube step. In CI, ``make test`` runs the self-test as ``model/fault_selftest``.
