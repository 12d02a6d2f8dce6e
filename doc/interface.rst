Uvarovite-LBIST interface specification
=======================================

Uvarovite-LBIST tests one partition of 512 scan chains. In logic BIST mode a
64-bit ring generator fills the chains through a phase shifter, the partition
captures with launch-on-capture pulses in two clock domains, and the responses
are X-masked, compacted from 512 to 64 bits and folded into a 64-bit MISR whose
signature is compared, once per interval, with an expected value from OTP. In
manufacturing mode the tester feeds the ring generator through 8 channels and
reads the compacted responses on 8 outputs.

This document gives everything that is visible at the ports and registers of
``uvl_top``. A reference model and the top-level tests are written from it
alone. Where two requests can meet on one register or resource, the outcome is
stated here, or it is stated that the order is free.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Clock
     - Rate
     - Relation
     - Used for
   * - ``clk``
     - 320 MHz
     - reference
     - the controller, APB (PCLK), OTP, domain A capture
   * - ``clk_b``
     - 160 MHz
     - synchronous, every rising edge coincides with a ``clk`` rising edge
     - domain B clock gate and the ``clk_b`` phase toggle only
   * - ``tck``
     - up to 40 MHz
     - asynchronous
     - the TAP

A ``clk`` rising edge that coincides with a ``clk_b`` rising edge is called a
B edge below. Every other ``clk`` edge is a B edge.

Each clock has its own active-low asynchronous reset: ``rst_n`` (controller),
``rst_b_n`` (the ``clk_b`` toggle and gate) and ``trst_n`` (TAP). Resets are
asserted asynchronously and released through a two-stage reset synchronizer,
so the controller runs from the second ``clk`` edge after ``rst_n`` rises.
What a reset of one domain alone does is given in `Reset of one domain`_.

Top-level ports
---------------

``NUM_QPORTS`` is the number of Q-channel bus ports (2 in the shipped build).
``SCAN_EN_PART_STAGES`` is the number of scan-enable pipeline stages on the
partition side (1 in the shipped build, at most 2). All outputs are driven
from flops, except ``part_clk_a`` and ``part_clk_b`` (clock-gate outputs) and
``tap_tdo``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Reset value
     - Meaning
   * - ``clk``, ``clk_b``, ``tck``
     - in
     - 1
     -
     -
     - clocks
   * - ``rst_n``, ``rst_b_n``, ``trst_n``
     - in
     - 1
     - async
     -
     - active-low resets
   * - ``apb_paddr``
     - in
     - 12
     - clk
     -
     - byte address, bits [1:0] ignored
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - clk
     -
     - APB4 control
   * - ``apb_pwdata``
     - in
     - 32
     - clk
     -
     - write data
   * - ``apb_pstrb``
     - in
     - 4
     - clk
     -
     - write strobes, only 4'b1111 is accepted
   * - ``apb_pprot``
     - in
     - 3
     - clk
     -
     - protection, writes need ``apb_pprot[0]`` (privileged)
   * - ``apb_prdata``
     - out
     - 32
     - clk
     - 0
     - read data
   * - ``apb_pready``
     - out
     - 1
     - clk
     - 0
     - ready, low while the controller is in reset
   * - ``apb_pslverr``
     - out
     - 1
     - clk
     - 0
     - refused access
   * - ``tap_tms``, ``tap_tdi``
     - in
     - 1
     - tck
     -
     - IEEE 1149.1
   * - ``tap_tdo``, ``tap_tdo_en``
     - out
     - 1
     - tck falling
     - 0
     - IEEE 1149.1 data out and its enable
   * - ``tester_si``
     - in
     - 8
     - clk
     -
     - tester channels, manufacturing mode
   * - ``tester_so``
     - out
     - 8
     - clk
     - 0
     - tester outputs, manufacturing mode
   * - ``chain_si``
     - out
     - 512
     - clk
     - 0
     - scan-chain inputs
   * - ``chain_so``
     - in
     - 512
     - clk
     -
     - scan-chain outputs (last flop of each chain)
   * - ``scan_en``
     - out
     - 1
     - clk
     - 0
     - scan enable, one block stage
   * - ``part_clk_a``
     - out
     - 1
     - clk
     - runs
     - partition clock, domain A (gated ``clk``)
   * - ``part_clk_b``
     - out
     - 1
     - clk_b
     - runs
     - partition clock, domain B (gated ``clk_b``)
   * - ``q_reqn``
     - out
     - NUM_QPORTS
     - clk
     - all 1
     - Q-channel QREQn per bus port
   * - ``q_acceptn``
     - in
     - NUM_QPORTS
     - async
     -
     - Q-channel QACCEPTn per port
   * - ``q_deny``
     - in
     - NUM_QPORTS
     - async
     -
     - Q-channel QDENY per port
   * - ``q_active``
     - in
     - NUM_QPORTS
     - async
     -
     - Q-channel QACTIVE per port (status only)
   * - ``clamp_en``
     - out
     - 1
     - clk
     - 0
     - partition output clamp
   * - ``rh_req``
     - out
     - 1
     - clk
     - 0
     - reset-handoff request to the reset controller
   * - ``rh_ack``
     - in
     - 1
     - async
     -
     - reset-handoff acknowledge (partition reset asserted)
   * - ``droop_warn``
     - in
     - 1
     - async
     -
     - supply droop warning
   * - ``otp_req``
     - out
     - 1
     - clk
     - 0
     - OTP read request, one cycle
   * - ``otp_addr``
     - out
     - 16
     - clk
     - 0
     - OTP word address
   * - ``otp_rvalid``
     - in
     - 1
     - clk
     -
     - OTP read data valid, one cycle
   * - ``otp_rdata``
     - in
     - 64
     - clk
     -
     - OTP data word
   * - ``otp_rcheck``
     - in
     - 8
     - clk
     -
     - SECDED check bits of the word
   * - ``otp_rerror``
     - in
     - 1
     - clk
     -
     - OTP read failure, the word is treated as uncorrectable
   * - ``safe_err_p``, ``safe_err_n``
     - out
     - 1
     - clk
     - 0, 1
     - dual-rail error to the safety manager

The asynchronous inputs pass through two-flop synchronizers, so the block
reacts to them two or three ``clk`` edges after they change. ``q_active`` is
accepted for completeness of the Q-channel and starts nothing in this block.

Normal operation
----------------

A BIST run goes through these steps:

#. Software configures the block over APB and writes ``CTRL.START``.
#. Every ``q_reqn`` falls together. Each port answers with ``q_acceptn`` low
   (accept) or ``q_deny`` high (deny). While ports are answering, the block
   reads and checks the OTP header and the first interval record.
#. When every port has accepted, ``clamp_en`` rises.
#. The clocks are handed over: both partition clock gates are off for at least
   four ``clk`` cycles (two ``clk_b`` cycles), and from then on they only pass
   test pulses.
#. ``scan_en`` rises.
#. The windows run (see `Windows, intervals and the tag`_). Each window shifts
   ``L`` times and, except the last window of the run, ends with a capture.
#. The exit sequence runs (see `Exit`_), the reset handoff completes, the clamp
   is released and every port is woken.
#. ``RESULT`` shows the run's class and ``safe_err_p``/``safe_err_n`` show
   whether it was other than a pass.

The shift length ``L`` is ``RUN.SHIFT_LEN`` (1 to 200) and must equal the
length of the partition's chains. The run has ``I = RUN.INTERVAL_LAST + 1``
intervals of ``P = RUN.PATTERN_LAST + 1`` patterns.

Shift timing
------------

Every shift is one rising edge of both ``part_clk_a`` and ``part_clk_b`` on the
same B edge. ``part_clk_a`` passes one high phase of ``clk`` and ``part_clk_b``
one high phase of ``clk_b``. Within a window, consecutive shift edges are
exactly 4 ``clk`` edges apart (one slot) unless a droop pause intervenes.

* The bit shifted into chain ``j`` is the value of ``chain_si[j]`` just before
  the shift edge. ``chain_si`` never changes at a shift edge or at the
  ``clk`` edges just before and after it.
* The response bit of chain ``j`` for shift ``k`` is ``chain_so[j]`` as seen
  by the ``clk`` edge one edge before shift edge ``k``. The partition
  therefore has at least two ``clk`` cycles from a shift or capture edge to
  ``chain_so``, and at least two from ``chain_si`` to the shift edge. The
  synthesis constraints declare these as two-cycle paths.
* ``scan_en`` is high at every shift edge and low at every capture pulse as
  seen by the partition's flops after ``SCAN_EN_PART_STAGES`` stages clocked by
  the free-running ``clk``. With one partition stage the flops see a change of
  ``scan_en`` two edges after the block's own flop loads it.

Capture window
--------------

After the last shift edge ``s`` of a window (a B edge), ``scan_en`` falls at
edge ``s+1``, the pulse trains run, and ``scan_en`` rises at the edge after
the last capture pulse. With ``K = 1 + SCAN_EN_PART_STAGES`` the pulses are
placed as follows, in ``clk`` edges after ``s``.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Rule
   * - first pulse ``t0``
     - ``K+1``, rounded up to an even offset if the first train is domain B
   * - domain A pulses
     - ``nA = PULSES_A_M1+1`` pulses on consecutive edges
   * - domain B pulses
     - ``nB = PULSES_B_M1+1`` pulses on consecutive B edges (every second edge)
   * - A first (``B_FIRST = 0``)
     - A at ``t0 .. t0+nA-1``; B starts at ``t0+STAGGER`` rounded up to even
   * - B first (``B_FIRST = 1``)
     - B starts at ``t0``; A at ``t0+STAGGER .. t0+STAGGER+nA-1``
   * - last pulse ``tl``
     - the latest pulse of both trains
   * - next shift ``d``
     - ``tl+K+1``, rounded up to even in BIST mode and to a multiple of 4 in
       manufacturing mode
   * - overhead
     - ``d-4`` cycles beyond the pattern's shift

The legal ranges are 1 to 4 pulses per domain, either order, and a
``STAGGER`` of 0 to 6 ``clk`` edges. A ``STAGGER`` of 7 is refused. Trains may
overlap, and domain A and domain B may pulse on the same edge. Every legal
setting gives ``d`` of at most 20 with ``K`` of 2 or 3, so a pattern costs at
most 16 cycles beyond its 800-cycle shift. The worst case with ``K = 2`` is
one A pulse, stagger 6 and four B pulses: B at 10, 12, 14 and 16, ``d = 20``.
The worst case with ``K = 3`` is four A pulses at 4 to 7, stagger 6 and four B
pulses at 10 to 16, ``d = 20``.

A launch-on-capture pattern uses two or more pulses in a domain. The first
pulse launches the transition from the shifted state and the last one
captures. Paths between the domains see the other domain's pulses in the
order given by ``B_FIRST`` and ``STAGGER``.

Datapath
--------

The ring generator is a 64-bit internal-XOR register ``R`` that multiplies by
``x`` modulo the primitive polynomial

``p(x) = x^64 + x^63 + x^61 + x^60 + 1``.

One step is ``R' = (R << 1) XOR (R[63] ? 0xB000_0000_0000_0001 : 0)``, keeping
64 bits. In polynomial terms ``R' = x * R mod p(x)`` with bit ``i`` the
coefficient of ``x^i``.

The phase shifter gives chain ``j`` (``g = j div 64``, ``r = j mod 64``) the
XOR of three ring bits:

``chain_si[j] = R[r] XOR R[(r + 3 + 2g) mod 64] XOR R[(r + 23 + 5g) mod 64]``.

The 512 triples are distinct and each has three distinct bits.

For shift ``k`` of a pattern the chain inputs are taken from the ring state
``R_k`` and then the ring steps, ``R_(k+1) = step(R_k)``. The first pattern of
interval ``i`` starts from ``R_0 = SEED_i``, and each later pattern of the
interval continues from where the previous one ended, so pattern ``n`` of the
interval uses the states ``n*L`` to ``n*L+L-1`` after the seed.

On the unload side, the response bit ``b[j]`` of chain ``j`` for one shift is
masked and compacted:

* ``m[j] = b[j] AND NOT MASK[j]``, where ``MASK`` is the mask in force for the
  pattern being unloaded (see `X-masking`_).
* ``c[i]`` for ``i`` in 0 to 63 is the XOR of ``m[j]`` over the chains whose
  column contains ``i``. Chain ``j`` has the column
  ``{r, (r + 1 + g) mod 64, (r + 9 + 7g) mod 64}``. The 512 columns are
  distinct and have exactly three ones.
* The MISR ``M`` folds ``c`` once per shift:
  ``M' = (M << 1) XOR (M[63] ? 0x0000_0000_0000_001B : 0) XOR c``, which is
  ``x * M + c`` modulo the primitive polynomial
  ``q(x) = x^64 + x^4 + x^3 + x + 1``.
* The tester outputs are a second XOR level, ``t[k]`` is the XOR of
  ``c[i]`` over ``i mod 8 = k``. Every chain reaches one or three tester
  outputs.

The MISR is set to zero before the first shift of each interval's first
unloaded pattern. After the last shift of the interval's last pattern, ``M``
is the interval's signature and is compared with ``SIGNATURE_i``.

Windows, intervals and the tag
------------------------------

Loading and unloading overlap. Window ``w`` shifts in pattern ``w`` of the run
while it shifts out the response of pattern ``w-1``. A run without retries has
``I*P + 1`` windows: window 0 only loads (its unload is marked invalid and
reaches nothing), windows 1 to ``I*P-1`` load and unload, and the flush window
``I*P`` only unloads and ends without a capture. What ``chain_si`` carries in
the flush window is unspecified.

Pattern ``w`` belongs to interval ``w div P``. The load side of interval ``i``
(seed, capture configuration, low-toggle share) takes effect at the first
shift of window ``i*P``. The unload side (mask base, expected signature) takes
effect one window later, at the first unloaded shift of window ``i*P+1``,
because that is when interval ``i``'s first response reaches the unload path.
The last pattern of interval ``i`` is therefore unloaded during the first
window of interval ``i+1``, under interval ``i``'s mask. Inside the block the
unload-side control travels with the data as a window tag (interval, pattern,
unload-valid, first and last pattern, first and last shift).

Interval records are read from OTP ahead of use into a two-record staging
buffer. A stage is freed only after its unload-side fields have taken effect.
If record ``i`` is not ready when window ``i*P`` is due, the block waits
before that window's first shift, bounded by the OTP timeout. No other wait
happens in steady state.

Retry
~~~~~

When interval ``i``'s signature mismatches and ``MODE.RETRY_LIMIT`` allows
another attempt, interval ``i`` is run again. The block stops at the next
slot boundary (a capture train that has started completes), reads record ``i``
again, reseeds with ``SEED_i``, runs one unload-invalid window that loads
pattern 0 of interval ``i``, and continues exactly as the first attempt did,
including the boundary window into interval ``i+1``, which loads pattern 0 of
interval ``i+1`` again from a fresh read of record ``i+1``. Only the compare
of interval ``i`` is replaced. An attempt that matches makes the interval
intermittent. When every attempt mismatches the interval is a fail, and the
run stops after it if ``MODE.STOP_ON_FAIL`` is set or continues otherwise.

X-masking
---------

Each interval record carries a 512-bit mask base, one bit per chain, 1 for
masked. It applies to the unload of every pattern of its own interval (windows
``i*P+1`` to ``i*P+P``). A masked chain contributes 0 to the compactor.

Per-pattern overrides replace one 64-chain group's mask word for the unload of
exactly one pattern. In BIST mode they come from the record's override table,
in manufacturing mode from the override registers. An entry is two OTP words,
``{pattern[7:0], group[2:0]}`` in bits [10:0] of the first and the mask word in
the second. Entries are sorted by pattern. Overrides are not part of this
release (see the known issues of the README).

The block guarantees that no X reaches the MISR as long as the masks in force
cover every X source's chain for the pattern being unloaded.

Low-toggle shift
----------------

In BIST mode the record's ``LOW_TOGGLE`` field ``n`` (0 to 7) holds ``n`` of
the eight 64-chain groups at a constant ``chain_si`` for a whole pattern. The
held groups are chosen per pattern from an auxiliary 8-bit generator seeded
with the interval index. A held chain repeats the value it received at shift 0
of the pattern. Low-toggle shift is not part of this release, and a record
with ``LOW_TOGGLE`` other than 0 is treated as 0.

Manufacturing mode
------------------

Manufacturing mode is selected by ``MODE.MODE = 1``. The ring is cleared to
zero at run start and is not reseeded between patterns. The run has ``I*P``
patterns with the capture configuration of the ``CAPTURE`` register. Time is
divided into slots of four ``clk`` edges from the run's first slot ``E_0``,
without gaps, because the capture window is a whole number of slots. Each
slot is a warm-up, shift or capture slot.

* The first 8 slots are warm-up slots. The ring steps with injection and no
  shift happens. During them ``tester_so`` shows ``0xA5`` in even slots and
  ``0x5A`` in odd slots, and the tester aligns to this sequence.
* In a shift slot ``n`` the shift edge is ``E_n``, and ``tester_si`` is sampled
  at ``E_n + 2``. Channel ``c`` is XORed into ring bits ``8c`` and ``8c+4`` as
  the ring steps after that slot's shift.
* Capture slots carry no shift and no ring step, and the channel bits sampled
  in them are ignored.
* The compacted tester value of the response bit sampled before the shift of
  slot ``n`` is driven on ``tester_so`` from edge ``E_(n+2) + 2`` until edge
  ``E_(n+3) + 2``. Outside the slots that carry such a value ``tester_so`` is 0.

The MISR is idle and no signature is compared. A manufacturing run ends as
complete when every self-check held, and a complete run does not set the
dual-rail error. The tester cannot be stalled, so a droop warning aborts the
run. Manufacturing mode is not part of this release (see the known issues of
the README).

Isolation
---------

Entry
~~~~~

``q_reqn`` falls on every port in the same cycle. Q-channel forbids
withdrawing a request before the port has answered. When every port has
answered with an accept, the block asserts ``clamp_en``, takes over the
clocks and raises ``scan_en``, in that order, each step at least one cycle
after the previous one.

Quiesce cancel
~~~~~~~~~~~~~~

Before every port has accepted nothing in the partition has been touched. A
deny from any port, an abort, or a BIST fault other than a Q-channel timeout
in this phase cancels the quiesce: the block waits until every port has
answered (bounded by the Q-channel timeout), raises ``q_reqn`` on every port,
waits until every port has returned ``q_acceptn`` high and ``q_deny`` low, and
ends the run as aborted (deny or abort) or BIST fault, without clamp, clock
takeover or reset handoff.

A port that does not answer within ``WDOG_QCH`` cycles is a Q-channel
timeout, a BIST fault. The block then asserts ``clamp_en`` and takes the exit
below, with ``q_reqn`` held low on every port until the reset controller has
acknowledged the partition reset.

Exit
~~~~

After the last window, and on any abort or BIST fault once every port has
accepted, the block leaves in this order:

#. Pulse trains stop at a pulse boundary. A pulse that has started completes.
#. ``scan_en`` falls.
#. ``rh_req`` rises.
#. The block waits for ``rh_ack`` high (the partition reset is asserted).
#. The clocks are handed back: both gates off for at least four ``clk``
   cycles, then both pass their clocks continuously.
#. ``rh_req`` falls, and the block waits for ``rh_ack`` low (the reset
   controller has released the partition reset).
#. ``clamp_en`` falls.
#. ``q_reqn`` rises on every port, and the block waits for every
   ``q_acceptn`` high.

The partition is therefore quiesced and clamped from before the first shift
until the handoff completes. From an abort or BIST fault to ``rh_req`` high
takes at most 256 ``clk`` cycles. A self-check inside the block asserts
``clamp_en``, drops ``scan_en``, stops the pulses and raises ``rh_req`` by
itself if the normal exit has not raised ``rh_req`` within 128 cycles, and
then holds this safe state until ``rst_n``.

Each wait is bounded: ``WDOG_RESET`` for each ``rh_ack`` edge and
``WDOG_QCH`` for the wake-up. A missing ``rh_ack`` rise leaves the block in
the safe state (quiesced, clamped, ``rh_req`` high) with the error set. A
missing ``rh_ack`` fall or wake-up is logged as a BIST fault and the sequence
goes on to its end.

Droop
~~~~~

In BIST mode a ``droop_warn`` seen during the windows pauses shifting at the
next slot boundary. A capture train that has started completes. Shifting
resumes once the warning has been low for ``DROOP.RESUME`` consecutive cycles.
A pause that lasts ``DROOP.LIMIT`` cycles aborts the run with the droop cause.
A pause changes only timing, never the data shifted, compacted or compared,
and a reseed that falls into a pause happens when shifting resumes. In
manufacturing mode a droop warning during the windows aborts the run. Outside
the windows the warning is ignored.

OTP
---

Read port
~~~~~~~~~

The block raises ``otp_req`` for one cycle with ``otp_addr``. At most one read
is outstanding. The OTP answers with ``otp_rvalid`` high for one cycle, at
least one cycle after the request, with ``otp_rdata``, ``otp_rcheck`` and
``otp_rerror``. A response with no read outstanding is ignored. A read that is
not answered within ``WDOG_OTP`` cycles is an OTP timeout. The port carries
no tag, so the OTP must drop a read in flight when ``rst_n`` is asserted. Records are
prefetched an interval ahead, so any latency up to the timeout keeps a run at
full speed. Per-pattern overrides and diagnostic words need a response within
47 cycles.

SECDED code
~~~~~~~~~~~

Every OTP word carries 8 check bits of an extended Hamming (72,64) code. Place
the 64 data bits, in order from bit 0, at the positions 1 to 71 that are not
powers of two (3, 5, 6, 7, 9, ...). Check bit ``m`` (0 to 6) is the XOR of the
data bits whose position has bit ``m`` set. Check bit 7 is the XOR of all 64
data bits and check bits 0 to 6. On a read the block forms the syndrome ``s``
(recomputed XOR received check bits 0 to 6) and the overall parity ``e`` of
all 72 received bits.

.. list-table::
   :header-rows: 1

   * - ``s``
     - ``e``
     - Result
   * - 0
     - 0
     - no error
   * - any
     - 1
     - single error: corrected if ``s`` is 0 (check bit 7), a power of two (a
       check bit) or a data position, and counted; uncorrectable if ``s`` is
       above 71
   * - not 0
     - 0
     - double error, uncorrectable

Image format
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Content
   * - 0x0000
     - header: [63:32] magic 0x5556_4C42, [31:24] version 0x01, [20:16]
       record count (1 to 16), other bits 0
   * - 0x0010 + 16*i
     - interval record ``i``, 11 words
   * - anywhere
     - override and diagnostic tables, addressed from the records

.. list-table:: Interval record
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [3:0]
     - ``INDEX``, the record's own interval index
   * - 0
     - [9:8], [11:10], [12], [15:13]
     - ``PULSES_A_M1``, ``PULSES_B_M1``, ``B_FIRST``, ``STAGGER``
   * - 0
     - [18:16]
     - ``LOW_TOGGLE``
   * - 0
     - [31:24], [47:32]
     - override entry count and table address
   * - 0
     - [63:48]
     - diagnostic table address, 0 for none
   * - 1
     - [63:0]
     - ``SEED``
   * - 2
     - [63:0]
     - ``SIGNATURE``, the expected MISR value
   * - 3 to 10
     - [63:0]
     - mask base, word ``3+n`` bit ``b`` masks chain ``64n+b``

Bits not listed are 0. The header is read and checked at every run start: a
wrong magic or version, or a record count below the run's interval count, is a
bad header. A record whose ``INDEX`` differs from the interval it was read
for, or whose ``STAGGER`` is 7, is a bad record. A diagnostic table holds one
word per pattern: [31:0] the folded signature ``M[31:0] XOR M[63:32]`` of the
pattern alone and [63:32] the parities of the 32 chain groups of 16 chains.

Registers
---------

The registers are 32 bits wide at word addresses. APB has no wait states:
``apb_pready`` is high in every access phase once the controller is out of
reset. ``apb_pslverr`` is high in the access phase of a refused access, and a
refused access changes nothing. Read data of write-only fields is 0.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5556_4C42
     -
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0000
     -
   * - 0x008
     - ``CTRL``
     - WO
     - 0
     - [0] ``START``, [1] ``ABORT``, [2] ``RELEASE``, [3] ``LOG_CLEAR``
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [1:0] ``OWNER`` (0 none, 1 APB, 2 TAP), [2] ``RUN_ACTIVE``, [3]
       ``ISOLATED``, [7:4] ``INTERVAL``, [15:8] ``PATTERN``, [16] ``ERROR``,
       [17] ``START_BLOCKED``
   * - 0x010
     - ``MODE``
     - RW
     - 0
     - [0] ``MODE`` (0 BIST, 1 manufacturing), [1] ``DIAG_EN``, [2]
       ``STOP_ON_FAIL``, [5:4] ``RETRY_LIMIT``
   * - 0x014
     - ``RUN``
     - RW
     - 0x00C8_FF0F
     - [3:0] ``INTERVAL_LAST``, [15:8] ``PATTERN_LAST``, [23:16]
       ``SHIFT_LEN`` (1 to 200)
   * - 0x018
     - ``CAPTURE``
     - RW
     - 0
     - [1:0] ``PULSES_A_M1``, [3:2] ``PULSES_B_M1``, [4] ``B_FIRST``, [7:5]
       ``STAGGER`` (0 to 6), manufacturing mode only
   * - 0x01C
     - ``DROOP``
     - RW
     - 0x1000_0040
     - [11:0] ``RESUME`` cycles, [31:16] ``LIMIT`` cycles (not 0)
   * - 0x020
     - ``WDOG_QCH``
     - RW
     - 4096
     - [15:0] cycles, not 0
   * - 0x024
     - ``WDOG_OTP``
     - RW
     - 1024
     - [15:0] cycles, not 0
   * - 0x028
     - ``WDOG_RESET``
     - RW
     - 65535
     - [15:0] cycles, not 0
   * - 0x02C
     - ``WDOG_PROGRESS``
     - RW
     - 4096
     - [15:0] cycles, not 0
   * - 0x040
     - ``RESULT``
     - RO
     - 0
     - [2:0] run result (0 none, 1 pass, 2 intermittent, 3 fail, 4 BIST
       fault, 5 aborted, 6 complete, 7 running), [4] ``ERROR``
   * - 0x044
     - ``CAUSE``
     - RO
     - 0
     - cause bits, see `Errors and classification`_
   * - 0x048
     - ``CLASS_LO``
     - RO
     - 0
     - interval ``n`` (0 to 7) class in bits [4n+2:4n], codes as ``RESULT``
   * - 0x04C
     - ``CLASS_HI``
     - RO
     - 0
     - intervals 8 to 15 the same way
   * - 0x050
     - ``RETRIES``
     - RO
     - 0
     - retries used by interval ``n`` in bits [2n+1:2n]
   * - 0x054
     - ``SIG_LO``
     - RO
     - 0
     - bits [31:0] of the last compared signature
   * - 0x058
     - ``SIG_HI``
     - RO
     - 0
     - bits [63:32] of the last compared signature
   * - 0x05C
     - ``OTP_STATUS``
     - RO
     - 0
     - [15:0] corrected single-bit errors (saturating), [16] ``HEADER_OK``

The configuration registers are ``MODE``, ``RUN``, ``CAPTURE``, ``DROOP`` and
the four ``WDOG`` registers. A write with an illegal value (``SHIFT_LEN`` of 0
or above 200, ``STAGGER`` of 7, a zero ``LIMIT`` or watchdog) is refused.
Reserved bits are written as 0 and read as 0. The log registers (``RESULT``
to ``SIG_HI``) and ``STATUS.ERROR`` keep their values until a ``LOG_CLEAR`` or
``rst_n``. ``OTP_STATUS`` counts from ``rst_n``, and ``HEADER_OK`` is cleared
by every ``START``.

Ownership and the run lock
~~~~~~~~~~~~~~~~~~~~~~~~~~

APB and the TAP see the same map. The block has one owner at a time. A side
takes ownership with its first accepted configuration write or ``START``
while the block is unowned, and at that moment every configuration register
returns to its reset value before the write itself is applied. A run can
therefore never mix the two sides' settings.

.. list-table::
   :header-rows: 1

   * - Request
     - Accepted when
     - Otherwise
   * - read of any register
     - always
     -
   * - configuration write
     - requester is the owner or the block is unowned, no run is active, the
       value is legal, and for APB ``apb_pprot[0]`` is 1 and ``apb_pstrb`` is
       4'b1111
     - refused
   * - ``START``
     - requester is the owner or the block is unowned, no run is active, and
       ``RESULT`` is 0 (the log is clear)
     - refused
   * - ``ABORT``
     - from APB always, from the TAP if it is the owner; with no run active it
       does nothing
     - refused
   * - ``RELEASE``
     - from the owner or APB while no run is active; the block becomes unowned
     - refused
   * - ``LOG_CLEAR``
     - from the owner, from APB, or from either side while unowned, while no
       run is active
     - refused
   * - ``CTRL`` write with more than one bit set, write to a read-only or
       unmapped address, read of an unmapped address
     - never
     - refused

A run is active from an accepted ``START`` until the isolation sequence has
ended and ``RESULT`` has left running (``STATUS.RUN_ACTIVE``). ``START`` is refused while the log holds any
result, so software reads and clears the log before each run, and a BIST
fault logged outside a run blocks starts until it is cleared
(``STATUS.START_BLOCKED``).

TAP
~~~

The TAP follows IEEE 1149.1 with a 5-bit instruction register that resets to
``IDCODE``.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Code
     - Data register
   * - ``IDCODE``
     - 0x01
     - 32 bits, 0x1554_2001
   * - ``REG_ACCESS``
     - 0x10
     - 45 bits
   * - ``BYPASS``
     - 0x1F and every other code
     - 1 bit

The ``REG_ACCESS`` register shifts in ``{WRITE, ADDR[11:0], WDATA[31:0]}``
(``WDATA`` bit 0 first). Update-DR starts the access unless one is in flight,
in which case the update is dropped and ``OVERRUN`` is set. Capture-DR loads
``RDATA[31:0]`` of the last completed access in bits [31:0], [32] ``ERROR``
(it was refused), [33] ``BUSY`` (an access is in flight) and [34] ``OVERRUN``
(cleared by this capture). TAP accesses obey the same rules as APB accesses,
without the ``apb_pprot`` and ``apb_pstrb`` conditions. The TAP is not part
of this release (see the known issues of the README); ``tap_tdo_en`` stays
low.

Errors and classification
-------------------------

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Class
     - Action
   * - 0
     - signature mismatch
     - fail, or intermittent if a retry matches
     - retry, then stop or continue by ``STOP_ON_FAIL``
   * - 1
     - ``ABORT`` that ends in the exit
     - aborted
     - exit
   * - 2
     - ``q_deny`` from a port
     - aborted
     - cancel the quiesce
   * - 3
     - droop pause over ``LIMIT``, droop in manufacturing mode
     - aborted
     - exit
   * - 4
     - Q-channel timeout
     - BIST fault
     - exit with ``q_reqn`` held low, or log only at wake-up
   * - 5
     - OTP timeout
     - BIST fault
     - exit
   * - 6
     - reset acknowledge timeout
     - BIST fault
     - stay safe (rise) or log (fall)
   * - 7
     - progress timeout
     - BIST fault
     - exit
   * - 8
     - OTP uncorrectable error
     - BIST fault
     - exit
   * - 9
     - bad header or bad record field
     - BIST fault
     - exit
   * - 10
     - record index wrong
     - BIST fault
     - exit
   * - 11
     - state not one-hot
     - BIST fault
     - exit
   * - 12
     - PRPG parity
     - BIST fault
     - exit
   * - 13
     - MISR parity
     - BIST fault
     - exit
   * - 14
     - shift, pattern or interval count mismatch
     - BIST fault
     - exit
   * - 15
     - configuration copy mismatch
     - BIST fault
     - exit
   * - 16
     - compare rails disagree
     - BIST fault
     - exit
   * - 17
     - ``clk_b`` phase lost
     - BIST fault
     - exit
   * - 18
     - ``ABORT`` that ends in a quiesce cancel
     - aborted
     - cancel the quiesce

Bits 19 to 31 are 0. An ``ABORT`` is logged by the way the run ends, because
one that meets the last accept in the input synchronizers can still end in
either a quiesce cancel or the exit. An OTP single-bit error is corrected and
counted and has no class. Every answered read counts, including one whose word
is dropped because a retry or a stop restarted the reads. Before every port has accepted, every cause other than a Q-channel
timeout cancels the quiesce instead of taking the exit. With no run active, a
BIST fault (a lost ``clk_b`` phase, say) is logged with result BIST fault and
sets the error, but no handoff is requested, because the partition is working
functionally.

The run result is the worst class seen: aborted, then BIST fault, then fail,
then intermittent, then pass. A manufacturing run with no cause ends as
complete. ``RESULT`` reads 7 (running) from ``START`` until the exit has
ended. A pass needs every interval's signature to match and the block's own
counts of shift pulses, patterns and intervals to agree with the
configuration. The count check works from the configuration's complemented
copy and from the interval index stored in each record, so a stuck bit in a
configuration field or an interval index cannot shorten a run into a pass. A
BIST run that ends with no cause and no fail but with an interval of the
configured count left unclassified is a BIST fault with cause 14.

The error outputs are a complementary pair from two flops: ``(0, 1)`` means
no error, ``(1, 0)`` means error, and equal values mean the block itself is
broken. The error is set as soon as any class other than pass or complete is
recorded, and only ``LOG_CLEAR`` or ``rst_n`` clears it.

Reset of one domain
-------------------

``rst_n`` alone resets the controller. While it is asserted and until the
synchronizer releases it, the outputs take safe values: both partition clocks
run functionally, ``scan_en``, ``clamp_en``, ``rh_req`` and ``otp_req`` are
low, every ``q_reqn`` is high, ``apb_pready`` is low, and the error pair is
``(0, 1)``. The log and configuration return to their reset values. The
integrator must reset the partition together with ``rst_n``, because a run in
progress is dropped without its exit sequence. An APB transfer whose access
phase meets the reset waits (``apb_pready`` low) and completes once the
controller runs. A TAP request that was already held when ``rst_n`` released
is acknowledged and dropped, never executed.

``rst_b_n`` alone stops the ``clk_b`` toggle. Once the block has seen the
toggle running, a missing toggle is a lost ``clk_b`` phase, a BIST fault: in a
run the exit follows, and with no run active it is logged. A run that reaches
the clock takeover while the toggle has never been seen also ends with a lost
``clk_b`` phase, because the test clocks cannot be placed.

``trst_n`` alone resets the TAP. An access in flight is dropped, and no access
reaches the register file that the TAP did not request. A run continues and
its result stays readable.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - APB and TAP in the same ``clk`` cycle, any registers
     - APB is served first, then the TAP request against the state APB left
       (for example both ``START`` while unowned: APB owns and starts, the TAP
       is refused)
   * - ``ABORT`` during quiesce, before every port accepted
     - quiesce cancel, aborted, cause 18; an ``ABORT`` within the synchronizer
       delay of the last accept ends either way, with the cause of the way
       taken
   * - ``ABORT`` during the windows or the capture window
     - exit at the next pulse boundary, aborted, cause 1
   * - ``ABORT`` during the exit
     - ignored, the run keeps the class it had
   * - ``ABORT`` and a BIST fault in the same cycle
     - both causes logged, result aborted
   * - droop warning at an interval boundary (reseed)
     - the reseed and first shift wait for the resume, data unchanged
   * - droop warning during a capture train
     - the train completes, shifting pauses after it
   * - signature mismatch while a droop pause is in force
     - the retry starts after the resume
   * - deny on one port while another accepts
     - quiesce cancel, aborted, cause 2
   * - ``LOG_CLEAR`` or a configuration write during a run
     - refused
   * - OTP error in the prefetch of a later record
     - the BIST fault is taken when it is found, not when the record is used
