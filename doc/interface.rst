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

The integrator keeps every ``clk_b`` rising edge within 50 ps of the ``clk``
rising edge it coincides with, measured at the block's pins. A ``clk`` rising
edge that coincides with a ``clk_b`` rising edge is called a B edge below.
Every other ``clk`` edge is a B edge.

Each clock has its own active-low asynchronous reset: ``rst_n`` (controller),
``rst_b_n`` (the ``clk_b`` phase toggle) and ``trst_n`` (TAP). Resets are
asserted asynchronously and released through a two-stage reset synchronizer,
so the synchronizer releases the controller at the second ``clk`` edge after
``rst_n`` rises, and the controller acts from the third.
What a reset of one domain alone does is given in `Reset of one domain`_.

Top-level ports
---------------

``uvl_top`` has two parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Shipped build
     - Meaning
   * - ``NUM_QPORTS``
     - 2
     - Q-channel bus ports of the partition
   * - ``SCAN_EN_PART_STAGES``
     - 1
     - scan-enable pipeline stages on the partition side, at most 2

All outputs are driven from flops, except ``part_clk_a`` and ``part_clk_b``,
which are clock-gate outputs. ``tap_tdo`` and ``tap_tdo_en`` come from flops
on the falling edge of ``tck``. ``chain_si`` has no reset value. Every run
loads all 512 bits before its first shift edge, and the partition reads them
only at shift edges, so a reset value could never be seen. ``chain_si`` keeps
its value while ``rst_n`` is asserted, and until the first run it is unknown
in a 4-state simulation.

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
     - write strobes
   * - ``apb_pprot``
     - in
     - 3
     - clk
     -
     - protection type, ``apb_pprot[0]`` set for a privileged write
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
     - none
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
   * - ``tp_en``
     - out
     - 16
     - clk
     - 0
     - test-point group enables (see `Test points`_)
   * - ``tp_mode``
     - out
     - 1
     - clk
     - 0
     - partition clocks under test control, the second enable of every test
       point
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
     - supply droop warning, seen only if high for at least two ``clk``
       cycles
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

The phase shifter gives chain ``j`` the XOR of three ring bits from row ``j``
of the phase-shifter table ``PS``:

``chain_si[j] = R[PS[j][0]] XOR R[PS[j][1]] XOR R[PS[j][2]]``.

The phase-shifter table and the compactor table are given in
`Phase-shifter and compactor tables`_.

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
  ``{CP[j][0], CP[j][1], CP[j][2]}`` from the compactor table ``CP``.
* The MISR ``M`` folds ``c`` once per shift:
  ``M' = (M << 1) XOR (M[63] ? 0x0000_0000_0000_001B : 0) XOR c``, which is
  ``x * M + c`` modulo the primitive polynomial
  ``q(x) = x^64 + x^4 + x^3 + x + 1``.
* The tester outputs are a second XOR level, ``t[k]`` is the XOR of
  ``c[i]`` over ``i mod 8 = k``. Every chain reaches exactly three tester
  outputs, because the three inputs of a column differ modulo 8.

The MISR is set to zero before the first shift of each interval's first
unloaded pattern. After the last shift of the interval's last pattern, ``M``
is the interval's signature and is compared with ``SIGNATURE_i``.

Phase-shifter and compactor tables
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two tables are constants of this specification. Each has 512 rows of
three indices in 0 to 63, one row per chain in chain order. ``PS[j]`` holds
the ring bits of chain ``j`` and ``CP[j]`` the MISR inputs of its column. The
RTL reads them from the package ``uvl_table_pkg`` (``PS_TAP_TABLE`` and
``CP_TAP_TABLE``), and the reference model reads the same numbers from its
header ``uvl_tables.h`` (``kPhaseShifterTaps`` and ``kCompactorTaps``). Both
files are written by the table generator (``make tables``) and are never
edited by hand. The generator draws the rows from a fixed seed, so it writes
the same files on every run.

Write ``L_j(R)`` for the phase-shifter output of chain ``j`` on ring state
``R``, and ``c_j(x)`` for the column of chain ``j`` as a polynomial with
coefficient 1 at ``x^i`` for each MISR input ``i``. The tables have these
properties:

.. list-table::
   :header-rows: 1

   * - Property
     - Phase shifter
     - Compactor
   * - Row
     - three distinct ring bits
     - three distinct MISR inputs, distinct modulo 8
   * - Load on each bit
     - every ring bit feeds exactly 24 chains
     - every MISR input collects exactly 24 chains
   * - Separation
     - ``L_i(x^d * R)`` and ``L_j(R)`` differ as functions of ``R`` for
       every pair of chains and every ``d`` from 0 to 51,200, except
       ``i = j`` with ``d = 0``
     - ``x^d * c_i(x) mod q(x)`` differs from ``c_j(x)`` for every pair of
       chains and every ``d`` from 0 to 200, except ``i = j`` with ``d = 0``
   * - Closest pair (``make test``, ``model/galois_check``)
     - 84,099,668,584,799 ring steps
     - 105,491,498,941,968 shifts

In words, no chain carries another chain's sequence, or its own, shifted by
up to 51,200 ring steps, which is one interval of 256 patterns of 200 shifts.
Two error bits on two chains, or on one chain at two shifts, of one unload of
up to 200 shifts reach the MISR as ``x^d * c_i + c_j``, which is never zero,
so two errors never cancel in the signature. The distinct residues modulo 8
make every chain visible on three tester outputs in manufacturing mode.

The generator proves the separation by stepping every row through the whole
range. The galois check of ``make test`` proves it again with discrete
logarithms in GF(2^64) and reports the closest pairs given above. It also
checks the rows and loads, and that the model header holds the same numbers
as the RTL package.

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
shift of window ``i*P``. The unload side (mask base, expected signature, override
table and diagnostic table) takes effect one window later, at the first unloaded shift of window ``i*P+1``,
because that is when interval ``i``'s first response reaches the unload path.
The last pattern of interval ``i`` is therefore unloaded during the first
window of interval ``i+1``, under interval ``i``'s mask. Inside the block the
unload-side control travels with the data as a window tag (interval, pattern,
unload-valid, first and last pattern, first and last shift).

Interval records are read from OTP ahead of use into a two-record staging
buffer. A stage is freed only after its unload-side fields have taken effect.
If record ``i`` is not ready when window ``i*P`` is due, the block waits
before that window's first shift, bounded by the OTP timeout. In BIST mode a
window whose unload needs overrides or a diagnostic word that are not yet
staged waits the same way (see `X-masking`_ and `Diagnostics`_). No other
wait happens in steady state.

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
exactly one pattern. An override word replaces the base word of its group, and
the groups without an override keep the base. Overrides never accumulate: the
next pattern starts again from the base.

In BIST mode the overrides of interval ``i`` come from its record's override
table, ``COUNT`` entries (0 to 255) of two words at the table address, entry
``e`` at ``ADDR + 2e``:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [7:0]
     - pattern ``p`` of the interval
   * - 0
     - [10:8]
     - group ``g``
   * - 1
     - [63:0]
     - mask word, bit ``b`` masks chain ``64g + b``

The entry applies to the unload of pattern ``p`` of interval ``i`` (window
``i*P + p + 1``). For ``p = P-1`` that unload falls into the first window of
interval ``i+1``, and the override is still interval ``i``'s. The entries must
be sorted by pattern (non-decreasing), the groups of one pattern must be
distinct, and ``p`` must not exceed ``PATTERN_LAST``. An entry that breaks one
of these rules, or has other bits of word 0 set, makes the record bad (cause
9, a BIST fault) when it is read, so a pattern has at most eight entries.

The entries of a pattern must be staged by the time the window that unloads
it is due. If they are not, the block waits before that window's first shift,
as it does for a record, bounded by ``WDOG_OTP`` for each read. A wait changes
timing only. A retry and a diagnostic re-run read the table again from its
first entry.

In manufacturing mode the mask base and the overrides come from the
registers ``MFG_MASK_0`` to ``MFG_MASK_15`` and ``MFG_OVR_*`` (see
`Registers`_). The base applies to the unload of every pattern of the run.
Entry ``e`` (0 to ``MFG_OVR_COUNT - 1``) applies to the unload of run
pattern ``u = interval*P + pattern`` equal to its ``PATTERN`` field, in group
``GROUP``. The entries need not be sorted. Where two entries name the same
pattern and group, the higher-numbered entry wins. A run may be longer than
the table: patterns that no entry names are unloaded under the base, so a
tester that needs more than eight overrides splits its run.

The block guarantees that no X reaches the MISR as long as the masks in force
cover every X source's chain for the pattern being unloaded.

Low-toggle shift
----------------

In BIST mode the record's ``LOW_TOGGLE`` field ``n`` (0 to 7) holds ``n`` of
the eight 64-chain groups at a constant ``chain_si`` for a whole pattern. A
held chain repeats in shifts 1 to ``L-1`` the value it received at shift 0 of
the pattern. The ring steps as usual, so the chains that are not held, and
every later pattern, see exactly the values they would see with ``n = 0``.

The held groups come from an 8-bit selector ``S`` that steps once per
pattern as ``S' = (S << 1) XOR (S[7] ? 0x1D : 0)`` (the polynomial
``x^8 + x^4 + x^3 + x^2 + 1``). Pattern ``p`` of interval ``i`` uses
``S_p``, the selector after ``p`` steps from ``0x80 | i``, and holds the
groups ``(S_p[2:0] + k) mod 8`` for ``k = 0`` to ``n-1``. For example pattern
0 of interval 3 with ``n = 2`` has ``S_0 = 0x83`` and holds groups 3 and 4,
and pattern 1 has ``S_1 = 0x1B`` and holds groups 3 and 4 as well, pattern 2
has ``S_2 = 0x36`` and holds groups 6 and 7. A retry or a diagnostic re-run
repeats the selection of the first attempt. No group is held in
manufacturing mode or in the flush window.

Test points
-----------

The partition can carry test points in 16 groups. The block drives one enable
per group on ``tp_en`` and a common ``tp_mode``, and a test point acts only
while its group's ``tp_en`` bit and ``tp_mode`` are both high.

The partition must follow this integration rule:

* Test points add no scan flop, so every chain stays at 200 flops.
* A test point sits on a combinational net between scan flops. It never
  touches a clock, a clock-gate enable, a set or reset, the scan enable, the
  scan path or a test-control net, so an enabled point leaves every shift
  unchanged.
* A control point is one gate on such a net that forces it to 0 or 1 or
  inverts it. It acts while its group's bit and ``tp_mode`` are high and,
  where it reads one, while an existing scan flop of the partition holds 1.
* An observe point XORs such a net into the functional data input of an
  existing scan flop of its own clock domain, ahead of the scan multiplexer,
  under the same two enables.
* The net of a point and the flop it reads are free of X in test, so an
  enabled point never carries an X source into a chain that the masks leave
  open.
* With ``tp_en`` at zero, or ``tp_mode`` low, the partition captures exactly
  as it would without test points.

The test-point words of an image must leave every group at 0 in at least one
interval of a run. A defect that holds a point's enable on then shows up as
a mismatch in that interval, where a run that enabled the group everywhere
would pass with it. A manufacturing test program does the same across its
runs. The partition's fault list includes the enable logic of its points.

In BIST mode the word of interval ``i`` comes from word 11 of its record (see
`Image format`_), and in manufacturing mode from ``TP_ENABLE``, the same word
for the whole run. The block commits the word with the seed and the capture
setting of the interval, at the start of the interval's first window: ``tp_en``
takes the new word one ``clk`` edge before the first shift edge of the window
that loads pattern 0, while ``scan_en`` is high, so the word is in force for
every capture of the interval and a test point costs no cycle of the pattern
budget. A retry or a diagnostic re-run of interval ``i`` commits word ``i``
again at its first window. From the run's first commit until the exit,
``tp_en`` equals the committed word, also through record and override waits,
droop pauses, the stop before a retry, the flush window (which keeps the
last interval's word) and the hold before the exit.

The exit clears ``tp_en`` in its first step, in the cycle after a capture
train that has started has stopped at a pulse boundary, and no capture pulse
follows until the next run's first window. An ``ABORT`` or a BIST fault
between the launch and the capture pulse therefore leaves ``tp_en`` unchanged
until the train has stopped. ``tp_en`` is zero from ``rst_n``, between runs,
during a quiesce and its cancel, and in the safe state of `Exit`_, whatever
the sequence had reached. The self-check clears it one cycle after it
decides on the safe state, on the edge at which ``rh_req`` rises, and a
capture pulse whose gate was already enabled can still land on that edge, but
none follows it. ``TP_APPLIED`` reads the word on ``tp_en`` in the
cycle in which the access is served. Bits [63:16] of word 11 are ignored.
When an ``ABORT``, a BIST fault or a retry order meets a commit edge, the
order of the two is free.

``tp_mode`` rises in the cycle after the clock takeover of the entry ends,
when the partition clocks pass only test pulses, and falls in the first cycle
of the clock handback of the exit, while the partition reset is still
asserted and before either clock runs functionally. It is low from ``rst_n``,
while either partition clock runs functionally, and in the safe state that
the self-check forces. When ``rh_ack`` never rises, the exit keeps the clocks
under test control with no pulse, so ``tp_mode`` stays high there while
``tp_en`` is zero. A
partition that is out of reset, or whose clocks run functionally, therefore
never sees a test point act, even with a ``tp_en`` bit stuck at 1.

The block checks both outputs in every cycle, in a run and outside it. The
guard keeps its own copy of the committed word, taken from word 11 of the
record in use or from ``TP_ENABLE`` at the commit edge that the guard places
itself (below), not at the sequencer's commit. A commit that the sequencer
never makes therefore leaves ``tp_en`` on the word before against a new copy,
unless the two words are equal. A ``tp_en`` that differs from that copy,
a ``tp_en`` that is not zero outside the span from the first commit to the
exit's first step, or a ``tp_mode`` that differs from the clock controller's
state (high exactly while the partition clocks are under test control) is a
BIST fault with cause 19. So is a change of ``tp_en`` at any edge other than
these three: the commit edge of an interval's first window (one ``clk`` edge
before the window's first shift edge, also in a retry and a re-run), the
exit's first step, and the edge at which the self-check clears it in the
safe state. The guard places the commit edge from its own count of shift
pulses and windows, not from the sequencer's, so a word that is right but
arrives early (during the last capture of the interval before) or late is
caught. Outside a run this is logged and blocks ``START`` like any BIST
fault seen without a run. The change check keeps its cause until ``rst_n``,
because a change at a wrong edge is seen in one cycle only, so after it
``LOG_CLEAR`` logs cause 19 again, the error stays set and ``START`` stays
blocked until the reset. The other parts of cause 19 compare levels in every
cycle, so they log the cause again after a ``LOG_CLEAR`` for as long as the
difference lasts, and one that has gone (a ``tp_mode`` that was stuck for a
while, say) is cleared by it.

Deterministic top-up intervals
------------------------------

An interval record of an image with header version 0x02 has a word 12, the
top-up word (see `Image format`_). A word 12 of 0 makes the interval
pseudo-random, exactly as in an image of version 0x01, whose records have no
word 12 and whose intervals are all pseudo-random. A record whose word 12 has
a ``D`` from 1 to ``P`` makes the interval a top-up interval: its patterns 0
to ``D-1`` are deterministic, and its patterns ``D`` to ``P-1`` are a
pseudo-random tail. Everything else of the record (capture setting, mask
base, overrides, test-point word, expected signature, diagnostic table) acts
as in a pseudo-random interval, and a top-up interval has exactly the windows,
slots and captures of a pseudo-random one.

.. list-table:: Top-up word (record word 12)
   :header-rows: 1

   * - Bits
     - Field
     - Legal values
   * - [8:0]
     - ``D``, deterministic pattern count
     - 0 (pseudo-random interval) or 1 to ``P``
   * - [19:16]
     - ``C``, injected channels
     - 1, 2, 4 or 8 when ``D`` is not 0
   * - [47:32]
     - ``STREAM_ADDR``, OTP address of the stream's first word
     - ``STREAM_ADDR + STREAM_LEN <= 0x1_0000``
   * - [63:48]
     - ``STREAM_LEN``, stream length in words
     - ``64*(STREAM_LEN-1) < D*L*C <= 64*STREAM_LEN``

The other bits are 0. With ``D = 0`` every bit of the word must be 0. A
record that breaks one of these rules, or that has ``D`` not 0 and a
``LOW_TOGGLE`` other than 0, is a bad record (cause 9), found when the
record's word 12 is read, before the record is used. ``L`` is ``SHIFT_LEN``,
locked for the run. The length rule means that the stream holds exactly the
``D*L*C`` bits that the deterministic windows inject, in whole words, with
fewer than 64 bits left over in its last word. Those left-over bits (bits
``D*L*C - 64*(STREAM_LEN-1)`` to 63 of the last word) must be 0: the block
checks them when it reads the last word, and a nonzero one is a bad record
(cause 9) at that read.

Stream format and injection
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stream is ``STREAM_LEN`` OTP words at ``STREAM_ADDR`` upward, each with
its own SECDED check bits, read in address order. Its bits are numbered from
bit 0 of the first word upward, then bit 0 of the next word, continuously
across the interval's deterministic patterns. Stream bit ``b`` is bit
``b mod 64`` of word ``b div 64``.

A deterministic shift slot is a shift slot of a window that loads pattern 0
to ``D-1`` of a top-up interval, in its first attempt, a retry or a re-run.
Counting the deterministic slots of one attempt from 0 (slot ``s = p*L + k``
for shift ``k`` of pattern ``p``), slot ``s`` injects stream bits ``s*C`` to
``s*C+C-1``: bit ``s*C+c`` is channel ``c`` for ``c`` in 0 to ``C-1``, and
channels ``C`` to 7 inject 0. Channel ``c`` enters ring bits ``8c`` and
``8c+4`` as in manufacturing mode.

In a deterministic slot the ring steps with the injection before the chain
inputs are taken, as in manufacturing mode: with ring state ``R`` before the
slot, ``R' = step(R) XOR inject`` and ``chain_si[j]`` of that shift is
``L_j(R')``. The interval's first window starts from ``R = SEED``, so the
first chain load of a top-up interval is ``L_j(step(SEED) XOR inject_0)``,
and ``SEED`` and the stream together are the compressed pattern. Every other
shift slot of BIST mode is unchanged: the chain inputs are ``L_j(R)`` and the
ring then steps to ``step(R)`` with no injection. The pseudo-random tail
therefore continues from the ring state that the last deterministic slot
left, and its first shift loads ``L_j`` of that state again. Held groups do
not occur, because a top-up record has a ``LOW_TOGGLE`` of 0.

A care bit on flop ``f`` of chain ``j`` (flop 0 at the scan-in end, flop
``L-1`` at the scan-out end) of pattern ``p`` is loaded by shift
``L-1-f`` of the window that loads ``p``.

Stream reads, buffer and waits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block reads the stream into a stream buffer of four corrected words, and
a parity bit (the XOR of the 64 corrected data bits) travels with each word
from the SECDED decoder to the injection register. Reads are made in this
order of priority: a stream word while the buffer has room, then override and
diagnostic words, then record words. The reader starts an interval's stream
at its base every time that interval's record is read for a load, in a first
attempt, a retry or a re-run, and reads the first words of the next top-up
interval's stream as soon as the current interval's stream has been read to
its end and the next record is staged.

The buffer and the unpacker that takes ``C`` bits per slot from its head
word are flushed, and the reader restarted, at every ``START``, every retry
and re-run, the first step of every exit, a BIST fault and ``rst_n``. No word
read before a flush is ever injected after it.

The unpacker leaves a word when its last ``C`` bits have been injected, and
leaves the stream's last word after the last deterministic slot of the
attempt (window ``D-1``, shift ``L-1``), whatever bits are left in it. It
never takes a word of the next stream before it has left the last word of
the current one in that way.

A deterministic shift slot is decided only when the unpacker holds that
slot's ``C`` bits. Otherwise the slot waits at its boundary until it does. A
wait changes only timing, never a bit shifted, compacted or compared. It is a
record wait, not a droop pause: ``WDOG_OTP`` bounds each read while it is
outstanding, the progress watchdog counts every cycle of the wait in which no
read is outstanding, and ``DROOP.LIMIT`` never counts it. A stream that has
run out (a wrong ``D``, ``C`` or length after the record check) therefore
ends as a progress timeout (cause 7) within ``WDOG_PROGRESS`` cycles.

A stream word that is uncorrectable is cause 8 and a stream read that times
out is cause 5, as for any OTP read. A single-bit error is corrected and
counted in ``OTP_STATUS.CORRECTED``.

Checks
~~~~~~

The guard folds the channel bits of every slice that the injection register
puts into the ring from one word (the XOR of channels 0 to ``C-1`` over the
word's slots) and compares the fold with the word's parity bit when the
unpacker leaves the word. A difference is cause 22, and so is a 1 on any of
channels ``C`` to 7 in a deterministic slot. A flush drops the partial
fold. A stuck bit in the stream buffer, the unpacker or the injection
register is therefore a BIST fault, never a wrong fail of the partition.
Because each channel enters the ring on two bits, the ring's own parity
prediction cannot see a wrong injected bit.

At the end of the last shift of window ``D-1`` of each attempt, the guard
checks, from its own count of deterministic slots and its own copy of the
record's ``D``, ``C`` and ``STREAM_LEN``, that the block has injected bits of
exactly ``STREAM_LEN`` words and that the word being injected last is the
stream's last word. A difference is cause 23, and so is an injection in a
shift slot that is not a deterministic slot by the guard's own count, or a
deterministic slot without an injection. The guard takes ``D``, ``C`` and
``STREAM_LEN`` from its own copy of the staged word 12, not from the
sequencer's. The guard's low-toggle check (cause 15) expects no held group
in a top-up interval. The fold starts again with the stream at each record
commit, so after a flush in the middle of an attempt (an exit, a stop or a
retry order) the words up to the next commit are not compared, while the
length checks still run.

Causes 22 and 23 are kept until ``rst_n``, because each check fires in one
cycle only. After such a fault ``LOG_CLEAR`` logs the cause again, the error
stays set and ``START`` stays blocked until the reset.

OTP rate
~~~~~~~~

A deterministic window needs ``200C/64`` stream words on top of up to 16
override words and one diagnostic word. Within the shortest window of 804
cycles, an OTP that returns a word every 39, 34, 27 or 19 ``clk`` cycles or
faster (latency plus one cycle per read) for ``C`` = 1, 2, 4 or 8 keeps a
top-up window with full overrides and a diagnostic word from waiting in
steady state. Without overrides and diagnostic words the figures are 257,
128, 64 and 32 cycles. The record reads (13 words) come on top, so at these
rates the first windows of an interval, and the windows of a re-run, can
still wait, as in a pseudo-random interval.

Register ``STREAM_STATUS`` shows the progress of the stream that the
decompressor takes words from, and causes 5, 7, 8, 9, 22 and 23 in ``CAUSE``
show its errors. After a run that ends normally it shows the last top-up
interval's stream with every word counted and ``ACTIVE`` at 0. After an
abort, a stop or a BIST fault it shows whichever stream the decompressor
took its last word from, which is unspecified.

Manufacturing mode
------------------

Manufacturing mode is selected by ``MODE.MODE = 1``. The run reads nothing
from OTP (``OTP_STATUS.HEADER_OK`` stays 0). The ring is cleared to zero at
run start and is not reseeded between patterns. The run has ``I*P`` patterns
with the capture configuration of the ``CAPTURE`` register, and the masks of
the ``MFG_*`` registers. Time is divided into slots of four ``clk`` edges
from the run's first slot, whose first edge ``E_0`` is a B edge, without gaps,
because the capture window is a whole number of slots. Slot ``n`` starts at
edge ``E_n = E_0 + 4n``, and each slot is a sync, warm-up, shift or capture
slot.

* The first 8 slots are sync slots. In sync slot ``n``, ``tester_so`` shows
  ``0xA5`` if ``n`` is even and ``0x5A`` if ``n`` is odd, from edge
  ``E_n + 2`` until edge ``E_(n+1) + 2``. The ring holds at zero and
  ``tester_si`` is ignored, so the tester can align to this sequence before
  its first bit is sampled.
* Slots 8 to 15 are warm-up slots. The ring steps with injection and no
  shift happens, and ``tester_so`` is 0.
* Slot 16 is the first shift slot. In a shift slot ``n`` the shift edge is
  ``E_n``. Window ``w`` has ``L`` shift slots, and every window but the last
  is followed by ``d/4 - 1`` capture slots, where ``d`` is the capture
  distance of `Capture window`_ (a multiple of 4 in this mode).
* In every warm-up and shift slot ``n``, ``tester_si`` is sampled at edge
  ``E_n + 1``, and channel ``c`` is XORed into ring bits ``8c`` and ``8c+4``
  as the ring steps at edge ``E_n + 2``:
  ``R' = step(R) XOR inject``, with ``inject`` bit ``8c`` and ``8c+4`` equal
  to channel ``c``. The tester must hold ``tester_si`` stable from edge
  ``E_n`` to edge ``E_n + 2``.
* Capture slots carry no shift and no ring step, and ``tester_si`` is
  ignored in them.
* The chain inputs of the shift at ``E_n`` are the phase-shifter output of
  the ring as it stands after every earlier step, so the first shift loads
  the ring after the 8 warm-up steps.
* The compacted tester value ``t`` of the response bit sampled before the
  shift of slot ``n`` (at edge ``E_n - 1``) is driven on ``tester_so`` from
  edge ``E_(n+2) + 2`` until edge ``E_(n+3) + 2``. Outside the sync slots
  and the slots that carry such a value ``tester_so`` is 0. The shift slots
  of window 0 unload nothing, so their values are 0, and the ``L`` shift
  slots of the flush window carry the last pattern's response.

In BIST mode ``tester_so`` stays 0.

The MISR is idle, no signature is compared, ``SIG_LO``, ``SIG_HI``,
``CLASS_LO``, ``CLASS_HI`` and ``RETRIES`` stay 0, and ``MODE.DIAG_EN`` and
``MODE.RETRY_LIMIT`` have no effect. A manufacturing run ends as complete
when every self-check held, the shift and pattern counts included, and a
complete run does not set the dual-rail error. The tester cannot be stalled,
so a droop warning from the first sync slot to the end of the flush window
aborts the run (cause 3) through the normal exit. Loading the ``MFG_*`` registers takes 41
``REG_ACCESS`` scans of at least 49 ``tck`` cycles each, about 50 us at
40 MHz, so there is no private data register for them.

Diagnostics
-----------

With ``MODE.DIAG_EN`` set, an interval whose final class is fail (every
attempt mismatched) is re-run once in diagnostic mode before the run goes
on. An interval whose record has a diagnostic table address of 0 is not
re-run, and its bit in ``DIAG_RUN.NO_TABLE`` is set. A fail found once the
run is already leaving (after an abort or a BIST fault) is not re-run.

A re-run of interval ``i`` reads record ``i`` again and runs exactly as a
retry does: one unload-invalid window, the windows of patterns 0 to ``P-1``,
and the boundary window, which loads pattern 0 of interval ``i+1`` again from
a fresh read of record ``i+1``, or the flush window after the last interval.
It uses the same masks, overrides, capture setting, low-toggle selection and
test-point word as the first attempt. During the re-run, for every pattern ``p``:

* the MISR is set to 0 before the pattern's first unloaded shift, and the
  folded signature ``F = M[31:0] XOR M[63:32]`` after its last unloaded shift
  is compared with bits [31:0] of table word ``p`` (OTP address
  ``DIAG_ADDR + p``);
* the parity ``G[k]`` of group ``k`` (0 to 31) is the XOR, over the ``L``
  shifts of the unload, of the masked response bits ``m[j]`` of chains
  ``16k`` to ``16k+15``, and it is compared with bit ``32+k`` of the table
  word;
* if ``F`` or any ``G[k]`` differs, the entry ``{interval i, pattern p,
  GROUPS = G XOR word[63:32]}`` is pushed into the fail FIFO. An entry whose
  ``GROUPS`` is 0 (only ``F`` differs) is pushed too.

When the last unload of the re-run has been compared, bit ``i`` of
``DIAG_RUN.RERUN`` is set, and if no pattern failed bit ``i`` of
``DIAG_CLEAN`` is set as well. A re-run that an abort or a BIST fault ends
early sets neither bit, and the entries it pushed stay in the FIFO. This
holds for every abort or BIST fault taken before the last unload's signature
reaches the compare, even when the sequencer, which stops at a pulse
boundary, still completes that unload (with ``L = 1`` an abort during the
last window can do so). An abort that arrives after that compare leaves both
bits as the re-run set them. The interval stays a fail
in both cases, because the run's result comes from the normal pass and its
retries only. A re-run changes none of ``RESULT``, ``CAUSE``, ``CLASS_*``,
``RETRIES`` and ``SIG_*``. With ``MODE.STOP_ON_FAIL`` the run stops after
the re-run's last unload.

The table word of pattern ``p`` must be staged when the window that unloads
``p`` is due, or that window waits before its first shift, bounded by
``WDOG_OTP`` for each read. A droop pause, an abort, a BIST fault or an
uncorrectable table word (cause 8) during a re-run act as they do in a normal
window. A re-run of an interval of ``P`` patterns adds ``P + 1`` windows to the
run, and the reads of record ``i`` and, unless ``i`` is the last interval, of
record ``i+1``.

The fail FIFO holds 16 entries. A push into a full FIFO is dropped and
counted in ``FIFO_STATUS.DROPPED``, which saturates at 0xFFFF.
``FIFO_HEAD`` shows the oldest entry without removing it, and a read of
``FIFO_POP`` returns the oldest entry's ``GROUPS`` and removes it. A read of
``FIFO_POP`` with the FIFO empty returns 0 and removes nothing. When a push
and a read of ``FIFO_POP`` meet in one cycle, the read sees the FIFO as it was
before the push: with the FIFO empty the read returns 0 and the pushed entry
stays, and with the FIFO full the read removes the oldest entry and the push
is kept, not dropped. A read of ``FIFO_POP`` is a request that only the owner, or either side
while the block is unowned, may make. The other side's read is refused and
pops nothing. A read from the TAP pops exactly as one from APB, and a TAP
read that meets an APB access is served after it, so it sees that cycle's
push and pop. The
FIFO, ``DROPPED``, ``DIAG_RUN`` and ``DIAG_CLEAN`` are part of the log: they
keep their values until ``LOG_CLEAR`` or ``rst_n``, and ``LOG_CLEAR``
empties the FIFO.

Isolation
---------

Entry
~~~~~

``q_reqn`` falls only once every port is in ``Q_RUN`` (``q_acceptn`` high and
``q_deny`` low, as the block's synchronizers show them), and then on every
port in the same cycle. A run that starts while a port is still completing an
earlier handshake (a slow wake-up in ``Q_EXIT``, a deny still held in
``Q_CONTINUE``) waits for it, bounded by ``WDOG_QCH`` cycles. A port still
out of ``Q_RUN`` at the bound ends the run as a BIST fault with cause 4
(Q-channel timeout), without any ``q_reqn`` fall, clamp, clock takeover or
reset handoff, as a quiesce cancel ends. An ``ABORT`` during this wait ends
the run as aborted (cause 18) without any request, and a BIST fault ends it
as a BIST fault in the same way. No answer given to an earlier request counts
for the new one.

Q-channel forbids withdrawing a request before the port has answered. When
every port has
answered with an accept, the block asserts ``clamp_en``, takes over the
clocks and raises ``scan_en``, in that order, each step at least one cycle
after the previous one.

Quiesce cancel
~~~~~~~~~~~~~~

Before every port has accepted nothing in the partition has been touched.
After ``q_reqn`` has fallen, a deny from any port, an abort, or a BIST fault
other than a Q-channel timeout cancels the quiesce: the block waits until
every port has answered (bounded by the Q-channel timeout), raises ``q_reqn``
on every port, waits until every port has returned ``q_acceptn`` high and
``q_deny`` low, and ends the run as aborted (deny or abort) or BIST fault,
without clamp, clock takeover or reset handoff. A port that does not return
to run within ``WDOG_QCH`` cycles of the ``q_reqn`` rise is logged as a
Q-channel timeout, and the cancel still ends without clamp or handoff.

A port that does not answer within ``WDOG_QCH`` cycles is a Q-channel
timeout, a BIST fault. The block then asserts ``clamp_en`` and takes the exit
below, with ``q_reqn`` held low on every port until the reset controller has
acknowledged the partition reset. The ``WDOG_QCH`` cycles count from the fall
of ``q_reqn``, also when a deny or an abort has started the cancel in the
meantime, and an answer that comes later is treated as no answer. For
example, with ``WDOG_QCH`` at 200, one port silent and another denying 150
cycles after ``q_reqn`` fell, the timeout comes 200 cycles after the fall, not
200 cycles after the deny, and the exit follows it.

Exit
~~~~

After the last window, and on any abort or BIST fault once every port has
accepted, the block leaves in this order:

#. Pulse trains stop at a pulse boundary. A pulse that has started completes.
#. ``scan_en`` falls.
#. ``rh_req`` rises.
#. The block waits for ``rh_ack`` high (the partition reset is asserted).
#. The clocks are handed back: both gates off for at least four ``clk``
   cycles, then both pass their clocks continuously (skipped when the clocks
   were never taken over, as after a Q-channel timeout of the entry, so they
   keep running functionally).
#. ``rh_req`` falls, and the block waits for ``rh_ack`` low (the reset
   controller has released the partition reset).
#. ``clamp_en`` falls.
#. ``q_reqn`` rises on every port, and the block waits for every
   ``q_acceptn`` high.

The partition is therefore quiesced and clamped from before the first shift
until the handoff completes. A retry is not an exit. The partition stays
clamped through the ``RETRY_LIMIT`` retries of an interval and its re-run,
and a further order is a BIST fault. From an abort or BIST fault to
``rh_req`` high takes at most 256 ``clk`` cycles. A self-check inside the
block asserts ``clamp_en``, drops ``scan_en``, stops the pulses and raises
``rh_req`` by itself if the normal exit has not raised ``rh_req`` within 128
cycles, and then holds this safe state until ``rst_n``.

The safe state ends the run with cause 14 added, and the error is set.
``RESULT`` reads BIST fault within two cycles of it, or aborted when an
``ABORT`` started the exit. ``LOG_CLEAR`` is still accepted by the register
file, but until ``rst_n`` it clears only the diagnostic part of the log (the
fail FIFO, ``DROPPED``, ``DIAG_RUN`` and ``DIAG_CLEAN``). The same holds
while the self-check counts its 128 cycles after the run has ended, that is
from the end of a run whose partition accepted the quiesce and has seen no
``rh_req``, or from a Q-channel timeout of the entry's answer wait, until the
self-check decides. A ``LOG_CLEAR`` there would otherwise clear the result
and let a ``START`` restart the run history that the self-check counts from. ``RESULT``,
``CAUSE``, the other log registers, ``STATUS.ERROR`` and the error pair keep
their values, so ``START`` stays refused. In the same span, from the end of
such a run until the decision and then in the safe state until ``rst_n``,
the run counts as active for every other request of `Ownership and the run
lock`_, so configuration writes, ``TP_ENABLE`` among them, ``START`` and
``RELEASE`` are refused as in a run. The register file takes this lock from
the self-check's own count and safe hold as well as from the sequencer's
report, so a faulty report cannot open it. The exit never ends in the safe
state, so once a ``START`` has been accepted since ``rst_n``,
``STATUS.ISOLATED`` reads 1 in it until ``rst_n``, whatever the sequencer
reports, from the edge at which the self-check decides on the safe state,
one edge before ``rh_req`` rises. ``STATUS.RUN_ACTIVE`` shows the run lock
and reads 1 through the whole span.

Each wait is bounded: ``WDOG_RESET`` for each ``rh_ack`` edge and
``WDOG_QCH`` for the wake-up. An ``rh_ack`` still high from an earlier
handoff when ``rh_req`` rises is taken as the acknowledge. A reset controller
that still holds it is logged again with cause 6 when the fall times out.
A missing ``rh_ack`` rise leaves the partition quiesced and clamped with
``rh_req`` high, the error set and cause 6 logged. That run has not ended, so
``RESULT`` stays at running and ``START`` is refused until ``rst_n``.
``LOG_CLEAR`` is refused there as well, as in any active run. A missing
``rh_ack`` fall or wake-up is logged as a BIST fault and the sequence goes on
to its end.

Droop
~~~~~

In BIST mode a ``droop_warn`` seen during the windows pauses shifting at the
next slot boundary. A warning is seen only if ``droop_warn`` stays high for at
least two ``clk`` cycles. A capture train that has started completes. Shifting
resumes once the warning has been low for ``DROOP.RESUME`` consecutive cycles.
A pause that lasts ``DROOP.LIMIT`` cycles aborts the run with the droop cause.
A pause changes only timing, never the data shifted, compacted or compared,
and a reseed that falls into a pause happens when shifting resumes. In
manufacturing mode a droop warning from the first sync slot to the end of
the flush window aborts the run. Outside these times the warning is ignored.

OTP
---

Read port
~~~~~~~~~

The block raises ``otp_req`` for one cycle with ``otp_addr``. The OTP answers
with ``otp_rvalid`` high for one cycle, at least one cycle after the request,
with ``otp_rdata``, ``otp_rcheck`` and ``otp_rerror``. A response with no read
outstanding is ignored. A read that is not answered within ``WDOG_OTP`` cycles
is an OTP timeout. The port carries no tag, so the block never issues a read
while an earlier one is unanswered, not even across runs, and the OTP must
drop a read in flight when ``rst_n`` is asserted.

The OTP timeout is timed only while a run is in force. A read that a run
leaves unanswered when it ends is not timed between runs, and no timeout of
it is logged there. A run that starts while a read of an earlier run is
still unanswered issues no read until that answer comes, and discards it.
That wait is an OTP wait of the new run, and its ``WDOG_OTP`` bound restarts
when the new run starts, so an answer that has not come within ``WDOG_OTP``
cycles ends the new run with cause 5, like any OTP timeout. An OTP that never answers a read therefore
ends every later run with cause 5 until ``rst_n``. A read answered within
``WDOG_OTP`` cycles of its own request never becomes a timeout of a later
run.

The block prefetches records into two stages. Records are read back to
back, one per interval, so a run without overrides or diagnostics runs at full
speed when a record's 12 reads (13 in an image of version 0x02), each taking
the OTP latency plus one cycle, fit within ``P`` windows. Otherwise the first
window of an interval waits. A pattern needs at most 16 override words and
one diagnostic word within its window, which is at least 804 cycles long at
``L = 200``, so the OTP must return a word every 47 cycles or faster to keep
those windows from waiting. The record reads come on top, so at that rate the
first two windows of an interval, and the windows of a diagnostic re-run, can
still wait. Reads are issued in the cycle after the previous response, by the
priority given under Stream reads. A record word that only a later window
needs is never read while an override or diagnostic word that the next window
needs is unread, but it can come before the table words of the windows after
that.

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
     - header: [63:32] magic 0x5556_4C42, [31:24] version 0x01 or 0x02,
       [20:16] record count (1 to 16), other bits 0
   * - 0x0010 + 16*i
     - interval record ``i``, 12 words in version 0x01 and 13 words in
       version 0x02
   * - anywhere
     - override and diagnostic tables and top-up streams, addressed from the
       records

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
   * - 11
     - [15:0]
     - ``TP``, the test-point word, bit ``g`` enables group ``g``
   * - 12
     - [63:0]
     - top-up word, version 0x02 only (see `Deterministic top-up
       intervals`_): [8:0] ``D``, [19:16] ``C``, [47:32] ``STREAM_ADDR``,
       [63:48] ``STREAM_LEN``

Bits not listed are 0. The header is read and checked at every run start: a
wrong magic, a version other than 0x01 and 0x02, or a record count below the run's interval count, is a
bad header. A record whose ``INDEX`` differs from the interval it was read
for, or whose ``STAGGER`` is 7, is a bad record, and so is a record with a
broken override table (see `X-masking`_). A diagnostic table holds one word
per pattern: [31:0] the folded signature ``M[31:0] XOR M[63:32]`` of the
pattern alone and [63:32] the parities of the 32 chain groups of 16 chains
(see `Diagnostics`_).

Registers
---------

The registers are 32 bits wide at word addresses. APB has no wait states:
``apb_pready`` is high in every access phase once the controller is out of
reset. A transfer whose setup phase ends at or before the second ``clk`` edge
after ``rst_n`` rises is served at the third, with ``apb_pready`` low until
then. ``apb_pslverr`` is high in the access phase of a refused access, and a
refused access changes nothing and returns read data 0. Read data of
write-only fields is 0.

An APB transfer is served in its setup phase. A read returns the value that
the register holds in the setup-phase cycle, which the access phase then
presents on ``apb_prdata``, and a write takes effect at the ``clk`` edge that
ends the setup phase. A read of ``STATUS`` in the setup phase that follows a
write therefore sees the write. A transfer whose access phase meets a reset
is served in the first cycle after the reset ends.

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
     - 0x0001_0005
     - [31:16] ``MAJOR``, [15:0] ``MINOR`` (this release reads 1.5)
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
       [17] ``START_BLOCKED`` (``RESULT`` is not 0, or ``ERROR`` is 1)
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
     - [15:0] cycles, at least 16
   * - 0x024
     - ``WDOG_OTP``
     - RW
     - 1024
     - [15:0] cycles, at least 16
   * - 0x028
     - ``WDOG_RESET``
     - RW
     - 65535
     - [15:0] cycles, at least 16
   * - 0x02C
     - ``WDOG_PROGRESS``
     - RW
     - 4096
     - [15:0] cycles, at least 64
   * - 0x030
     - ``TP_ENABLE``
     - RW
     - 0
     - [15:0] test-point word of a manufacturing run
   * - 0x040
     - ``RESULT``
     - RO
     - 0
     - [3:0] run result (see `Result codes`_), [4] ``ERROR``
   * - 0x044
     - ``CAUSE``
     - RO
     - 0
     - cause bits, see `Errors and classification`_
   * - 0x048
     - ``CLASS_LO``
     - RO
     - 0
     - interval ``n`` (0 to 7) class in bits [4n+3:4n], codes as ``RESULT``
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
   * - 0x060
     - ``DIAG_RUN``
     - RO
     - 0
     - [15:0] ``RERUN``, interval ``n`` was re-run in bit ``n``; [31:16]
       ``NO_TABLE``, with ``DIAG_EN`` set, interval ``n`` failed without a
       diagnostic table in bit ``16+n``
   * - 0x064
     - ``DIAG_CLEAN``
     - RO
     - 0
     - [15:0] interval ``n``'s re-run found no failing pattern in bit ``n``
   * - 0x068
     - ``FIFO_STATUS``
     - RO
     - 0
     - [4:0] ``COUNT``, entries held (0 to 16); [31:16] ``DROPPED``
   * - 0x06C
     - ``FIFO_HEAD``
     - RO
     - 0
     - [0] ``VALID``, [11:8] ``INTERVAL``, [23:16] ``PATTERN`` of the oldest
       entry, all 0 when the FIFO is empty
   * - 0x070
     - ``FIFO_POP``
     - RO, read pops
     - 0
     - ``GROUPS`` of the oldest entry, which the read removes
   * - 0x074
     - ``TP_APPLIED``
     - RO
     - 0
     - [15:0] the word on ``tp_en`` now
   * - 0x078
     - ``STREAM_STATUS``
     - RO
     - 0
     - [15:0] ``WORDS``, the words of the stream that have left the stream
       buffer for the decompressor since the stream last started at its
       base; [19:16] ``INTERVAL``, the interval of that stream; [24]
       ``ACTIVE``, that stream has words that have not left the buffer yet.
       All 0 after ``rst_n`` and from every ``START``; the values stay after
       the run
   * - 0x100 + 4n, n = 0 to 15
     - ``MFG_MASK_n``
     - RW
     - 0
     - bit ``b`` masks chain ``32n + b`` in manufacturing mode
   * - 0x140
     - ``MFG_OVR_COUNT``
     - RW
     - 0
     - [3:0] entries in use, 0 to 8
   * - 0x180 + 16e, e = 0 to 7
     - ``MFG_OVR_SEL_e``
     - RW
     - 0
     - [11:0] ``PATTERN``, the run pattern number; [14:12] ``GROUP``
   * - 0x184 + 16e
     - ``MFG_OVR_LO_e``
     - RW
     - 0
     - mask word bits [31:0] of entry ``e``
   * - 0x188 + 16e
     - ``MFG_OVR_HI_e``
     - RW
     - 0
     - mask word bits [63:32] of entry ``e``

The configuration registers are ``MODE``, ``RUN``, ``CAPTURE``, ``DROOP``, the
four ``WDOG`` registers, ``TP_ENABLE`` and the ``MFG_*`` registers. A write
with an illegal value (``SHIFT_LEN`` of 0 or above 200, ``STAGGER`` of 7, a
zero ``LIMIT``, a watchdog below its minimum, an ``MFG_OVR_COUNT`` above 8) is
refused, on APB with ``apb_pslverr`` and on the TAP with ``ERROR``, and the
register keeps its value.

The watchdog minimums keep the block's own pauses from ever timing out.
``WDOG_QCH``, ``WDOG_OTP`` and ``WDOG_RESET`` bound waits for an answer from
outside, and 16 cycles cover the block's own part of each wait (request flop,
input synchronizer and answer age). A port, OTP or reset controller that
answers within the programmed value minus 16 cycles therefore never times
out, and one that answers later may or may not, so software programs each of
the three at least 16 cycles above the worst latency of its responder.
``WDOG_PROGRESS`` counts only the block's own pauses (see `Errors and
classification`_), and its minimum of 64 is above the longest of them, so no
value that software can write makes a fault-free run end in a progress
timeout. Address ``0x18C + 16e`` is unmapped. Reserved bits are written as 0 and read as 0. The log registers
(``RESULT`` to ``SIG_HI``, ``DIAG_RUN`` to ``FIFO_POP`` and the FIFO itself)
and ``STATUS.ERROR`` keep their values until a ``LOG_CLEAR`` or ``rst_n``.
``OTP_STATUS`` counts from ``rst_n``, and ``HEADER_OK`` is cleared by every
``START``.

``STATUS.ISOLATED`` is 1 while the isolation sequence of a run is in
progress, from its request after an accepted ``START`` (which includes the
wait for every port to be in ``Q_RUN``) until the exit or the quiesce cancel
has ended. That is longer than the partition is clamped, which
``clamp_en`` shows. In the safe state that the self-check of `Exit`_ forces
the exit never ends, so after an accepted ``START`` the bit stays 1 there
until ``rst_n``.

A fault of the sequencer can be detected up to 256 cycles before the
self-check decides on the safe state, because the self-check first gives the
exit its own bound. In that time ``STATUS.ERROR`` reads 1 from the cycle in
which the error pair turns to ``(1, 0)``, and ``RESULT`` reads running or
BIST fault, never pass or complete. ``STATUS.ISOLATED`` shows the
sequencer's own report there, and the fault can have cleared the report
while the partition is still quiesced and clamped. A sequencer stuck in
idle, for example, ends the run in the guard's view, so ``RESULT`` reads
BIST fault and ``STATUS.ISOLATED`` reads 0 until the decision. Software must
therefore judge the partition by ``RESULT`` and ``STATUS.ERROR`` in that
time. ``STATUS.RUN_ACTIVE`` shows the run lock, which holds while ``RESULT``
reads running and, once the run has ended with the partition still clamped
and no ``rh_req`` raised, while the self-check counts towards its decision.
``LOG_CLEAR`` then clears only the diagnostic part of the log until the
decision, as it does in the safe state (see `Exit`_), so ``RESULT``,
``CAUSE`` and ``STATUS.ERROR`` keep their values, and configuration writes
and ``START`` are refused. From the decision on, both bits read 1 until
``rst_n``.
``STATUS.INTERVAL`` and ``STATUS.PATTERN`` give the interval and pattern being
shifted in, counted from 0. They are for progress display, and their values
during a retry or re-run and after a run are not specified.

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
   * - read of a mapped register other than ``FIFO_POP``
     - always
     -
   * - read of ``FIFO_POP``
     - requester is the owner or the block is unowned
     - refused, nothing is popped
   * - configuration write
     - requester is the owner or the block is unowned, no run is active, and
       the value is legal
     - refused
   * - ``START``
     - requester is the owner or the block is unowned, no run is active, and
       ``RESULT`` is 0 and ``STATUS.ERROR`` is 0 (the log is clear)
     - refused
   * - ``ABORT``
     - from APB always, or from the TAP if it is the owner. With no run
       active it does nothing.
     - refused
   * - ``RELEASE``
     - from the owner or APB while no run is active. The block becomes
       unowned.
     - refused
   * - ``LOG_CLEAR``
     - from the owner, from APB, or from either side while unowned, while no
       run is active
     - refused
   * - ``CTRL`` write with no command bit set (0, or a single reserved bit)
     - always, and it does nothing
     -
   * - ``CTRL`` write with more than one bit set, write to a read-only or
       unmapped address, read of an unmapped address
     - never
     - refused

Every APB write, ``CTRL`` included, is refused unless ``apb_pprot[0]`` is 1
and ``apb_pstrb`` is 4'b1111.

A run is active from an accepted ``START`` until the isolation sequence has
ended and ``RESULT`` has left running (``STATUS.RUN_ACTIVE``). It also counts
as active while the self-check of `Exit`_ counts towards the safe state after
the end of a run whose partition is still clamped, and in that safe state
until ``rst_n``. ``LOG_CLEAR`` is the exception there: it is accepted and
clears only the diagnostic part of the log (see `Exit`_). ``START`` is
refused while the log holds any result or the error, so software reads and
clears the log before each run, and a BIST fault logged outside a run blocks
starts until it is cleared (``STATUS.START_BLOCKED``). The error counts as
well as the result because fail and none differ in one bit of their codes,
and a fail must not be lost to a ``START`` behind one stuck bit.

TAP
~~~

The TAP follows IEEE 1149.1 with a 5-bit instruction register. The 16-state
controller is reset asynchronously by ``trst_n`` and synchronously by five
``tck`` rising edges with ``tap_tms`` high. ``tap_tms`` and ``tap_tdi`` are
sampled on the rising edge of ``tck``, and ``tap_tdo`` and ``tap_tdo_en``
change on the falling edge. ``tap_tdo_en`` is high exactly in the Shift-IR
and Shift-DR states (as seen after the falling edge), and ``tap_tdo`` is 0
whenever ``tap_tdo_en`` is low. Every register shifts least significant bit
first. Capture-IR loads ``0b00001``, and Test-Logic-Reset selects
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
     - 1 bit, captures 0

The ``REG_ACCESS`` register shifts in ``{WRITE, ADDR[11:0], WDATA[31:0]}``
(``WDATA`` bit 0 first, ``ADDR`` a byte address as on APB). Update-DR starts
the access only if the Capture-DR of the same scan showed ``BUSY`` 0.
Otherwise the update starts nothing and sets ``OVERRUN``, so a scan that
polls ``BUSY`` never replaces the answer it is waiting for, and the tester
repeats the access once ``BUSY`` reads 0. Capture-DR loads ``RDATA[31:0]`` of the last completed
access in bits [31:0], [32] ``ERROR`` (it was refused), [33] ``BUSY`` (an
access is in flight) and [34] ``OVERRUN`` (cleared by this capture), and 0 in
bits [44:35]. A write returns ``RDATA`` 0. TAP accesses obey the same rules
as APB accesses, without the ``apb_pprot`` and ``apb_pstrb`` conditions, and
the TAP side is ``OWNER`` 2.

An access crosses into ``clk`` through a four-phase handshake and is served
by the register file against the state that every earlier APB access left,
so the rules of `Requests that meet`_ hold. With ``tck`` at 40 MHz an access
started at Update-DR has completed by the next Capture-DR that follows a
pass through Run-Test/Idle of at least 2 ``tck`` cycles. Whatever the rate,
``BUSY`` tells a tester whether the access has completed. The answer that
the TAP takes is always the complete answer of its access, or ``ERROR`` set
and ``RDATA`` 0 when ``rst_n`` meets the access, never a mix of bits. An
access that the ``clk`` side has not served before ``rst_n`` is never
executed and always ends with ``ERROR``. For an access that it has served,
and whose answer the TAP has not yet taken, either answer is allowed,
because the acknowledge and the reset cross into ``tck`` through separate
synchronizers (for example a ``START`` that ran before the reset, taken after
a ``tck`` stop, reads either as accepted or as ``ERROR``).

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
     - exit with ``q_reqn`` held low, end without a request when a port is
       not in ``Q_RUN`` at the start, or log only (wake-up, return after a
       cancel)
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
     - MISR parity (the MISR, its snapshot or snapshot tag, or a parity check
       of a compactor stage, in either mode)
     - BIST fault
     - exit
   * - 14
     - shift, pattern or interval count mismatch, a retry or re-run order
       beyond the retry rules, a run that stays active after its isolation
       sequence has ended, the safe state forced by the self-check of
       `Exit`_, or a capture train that differs from the committed capture
       setting
     - BIST fault
     - exit
   * - 15
     - configuration copy mismatch, or held groups that differ from the
       low-toggle selection
     - BIST fault
     - exit
   * - 16
     - compare rails disagree, the two copies of the guard's cause path
       disagree, a ``LOG_CLEAR`` command is held, or the error outputs are not
       complementary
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
   * - 19
     - ``tp_en`` differs from the committed test-point word or is not zero
       outside the span from the first commit to the exit, or ``tp_mode``
       differs from the clock controller's state, or ``tp_en`` changes in a
       cycle other than a commit, the exit's first step or the safe state's
       clear (see `Test points`_)
     - BIST fault
     - exit
   * - 20
     - the run status that the sequencer reports to the register file
       (``STATUS.RUN_ACTIVE`` and ``STATUS.ISOLATED`` as the sequencer
       drives them) differs from its state
     - BIST fault
     - exit
   * - 21
     - the log's record of the run is broken: its two forms of the run-ended
       record disagree, or ``RESULT`` would read running while the sequencer
       and the isolation unit have both been idle for 32 cycles
     - BIST fault
     - exit
   * - 22
     - the fold of the bits injected from a top-up stream word differs from
       the word's parity bit, or a channel from ``C`` to 7 injects a 1 in a
       deterministic slot (see `Deterministic top-up intervals`_)
     - BIST fault
     - exit
   * - 23
     - the words of a top-up stream injected by the end of window ``D-1``
       are not exactly the stream's words, a stream bit is injected
       outside the deterministic slots, or a deterministic slot has no
       injection
     - BIST fault
     - exit

The compactor checks every register of its pipeline, from the response
register to ``tester_so``, and the MISR checks the window tag of its
snapshot, each against a parity bit that travels with the data, in every
cycle of both modes. A mismatch is cause 13, so a manufacturing run that
meets one ends as a BIST fault with the reset handoff, as a BIST run does.
The check keeps its cause until ``rst_n``, and after such a fault
``LOG_CLEAR`` logs the cause again and ``START`` stays blocked until the
reset. A fault-free run never raises it.

The progress watchdog counts ``clk`` cycles of a run without a progress
event. The progress events are a shift slot, a manufacturing sync slot, a
capture train, and every step of the run from one phase to the next (entry,
settle, record wait, shifting, capture, the hold before the exit, the exit
itself). It does not count while an
OTP read is outstanding (that read has ``WDOG_OTP``), while the block waits
for a Q-channel answer, for a port to reach ``Q_RUN`` or for ``rh_ack``
(``WDOG_QCH``, ``WDOG_RESET``), or
during a droop pause (``DROOP.LIMIT``). A count that reaches
``WDOG_PROGRESS`` is a progress timeout. From the last accept of the quiesce
until the flush window has ended, or an exit or stop was ordered, a run in
which no shift or capture pulse reaches the partition for 1024 cycles, not
counting the same waits, is a progress timeout as well, whatever state
changes happen. A window that waits for override entries or a diagnostic
word counts one cycle between the answer of each read and the next read, and
a window waits on at most 29 reads (16 override words, a diagnostic word and
a record). The longest stretch without a progress event in a fault-free run
is the 36-cycle hold after the flush window, which lets the last compare and
a retry order reach the sequencer before the exit. Both are below the
minimum ``WDOG_PROGRESS`` of 64.

The sequencer reports a run to the register file, which locks the
configuration and refuses ``START`` while it does. The report must be high
exactly while the sequencer's state is other than idle. It rises at the edge
at which the state leaves idle and falls at the edge at which the state
returns. The guard compares the two in every cycle, in a run and outside it,
and a difference is a BIST fault with cause 20. A report stuck high with no
run therefore sets the error and logs cause 20 instead of leaving the block
refusing every write in silence. Cause 20 is kept until ``rst_n``, because a
report that fails only in a run is not seen again after it, so ``LOG_CLEAR``
logs it again and ``START`` stays blocked.

Bits 24 to 31 are 0. An ``ABORT`` is logged by the way the run ends, because
one that meets the last accept in the input synchronizers can still end in
either a quiesce cancel or the exit. An OTP single-bit error is corrected and
counted and has no class. Every answered read counts, including one whose word
is dropped because a retry or a stop restarted the reads. Before every port has accepted, every cause other than a Q-channel
timeout after the fall of ``q_reqn`` cancels the quiesce instead of taking
the exit. With no run active, a
BIST fault (a lost ``clk_b`` phase, say) is logged with result BIST fault and
sets the error, but no handoff is requested, because the partition is working
functionally.

The run result is the worst class seen: aborted, then BIST fault, then fail,
then intermittent, then pass. A manufacturing run with no cause ends as
complete. ``RESULT`` reads running from ``START`` until the exit has
ended. A pass needs every interval's signature to match and the block's own
counts of shift pulses, patterns and intervals to agree with the
configuration. The count check works from the configuration's complemented
copy and from the interval index stored in each record, so a stuck bit in a
configuration field or an interval index cannot shorten a run into a pass. A
BIST run that ends with no cause and no fail but with an interval of the
configured count left unclassified is a BIST fault with cause 14.

Every capture train of a run is checked against the capture setting in
force when it started (the record's in BIST mode, ``CAPTURE`` in
manufacturing mode). The check is made at the first shift pulse or capture
start after the train, unless an exit or stop has been ordered by then. The
train must have ``PULSES_A_M1 + 1`` pulses on ``part_clk_a`` and
``PULSES_B_M1 + 1`` on ``part_clk_b``, and the first pulse of the second
domain must come ``STAGGER`` edges after the first pulse of the domain that
``B_FIRST`` names. When domain A is first, the B train may also start one
edge later, because domain B pulses only on B edges (see `Capture window`_).
Any other train is a BIST fault with cause 14. A train cut short by an
abort, a droop or the exit is never checked, because no shift follows it in
its run.

The groups held at each step of the ring are checked in both modes against
the selection of `Low-toggle shift`_, computed by the guard from its own
interval count and the record's ``LOW_TOGGLE``. In BIST mode every step of a
load window but the last holds the pattern's groups, and the step after a
reseed and the steps of the flush window hold none. A manufacturing run
holds no group at any step. Any other held group is a BIST fault with cause
15, also in a retry and a diagnostic re-run, which repeat the first
attempt's selection.

Both checks keep their cause until ``rst_n``, so after such a fault
``LOG_CLEAR`` logs the cause again, the error stays set without a break (see
below), and ``START`` stays blocked until the reset.

The error outputs are a complementary pair from two flops: ``(0, 1)`` means
no error, ``(1, 0)`` means error, and equal values mean the block itself is
broken. The error is set as soon as any class other than pass or complete is
recorded, and only ``LOG_CLEAR`` or ``rst_n`` clears it. A signature mismatch
sets it at its compare, before any retry, because the interval can then only
end as intermittent or fail. ``LOG_CLEAR``
loads ``CAUSE`` with the causes found in the cycle of the clear, among them
every cause that a check still holds, and the error with the same causes, so
the clear leaves the error set exactly when it leaves ``CAUSE`` other than 0.
A cause that is still held therefore keeps the error pair at ``(1, 0)`` and
``STATUS.ERROR`` at 1 in every cycle, and a clear never lets the pair read
``(0, 1)`` for a cycle while a check stays set. ``RESULT`` never
reads pass or complete while the error is set: a run that ends with the error
set and no cause, fail or intermittent interval to explain it, or with cause 0,
neither a fail nor an intermittent interval and no other cause, is a BIST
fault with cause 16. A run that a retry leaves unclassified because an abort
or a BIST fault came during the replay keeps its causes (0 and 1, or 0 and
the BIST fault's) and gets no cause 16.

The register file issues ``LOG_CLEAR`` for one cycle per accepted write, so
the guard sees it in at most three consecutive cycles (an APB write, a TAP
write served in the next cycle, and another APB write). A command that lasts
a fourth cycle is a fault of the block: it is refused, every later
``LOG_CLEAR`` is refused until ``rst_n``, and cause 16 is logged. A retry or
re-run order for an interval that has already had ``RETRY_LIMIT`` retries and,
with ``DIAG_EN``, its re-run is a BIST fault with cause 14, and so is a run
that orders more than four retries and re-runs per configured interval. The
retry rules never do either, so the block takes the exit instead of keeping
the partition clamped through further attempts.

Result codes
~~~~~~~~~~~~

``RESULT`` and each interval's field of ``CLASS_LO`` and ``CLASS_HI`` use
these four-bit codes:

.. list-table::
   :header-rows: 1

   * - Code
     - Result or class
   * - 0x0
     - none (the log is clear, or the interval was not classified)
   * - 0x1
     - fail
   * - 0x2
     - BIST fault
   * - 0x4
     - aborted
   * - 0x7
     - running
   * - 0xB
     - complete
   * - 0xD
     - intermittent
   * - 0xE
     - pass

Pass, intermittent and complete each differ from every other code in at
least two bits, so a bit stuck between the log and the register is never
read as one of them. The other eight values are never driven, and software
must take any of them as a broken log, as it would a BIST fault. An
interval's class is none, pass, intermittent, fail or BIST fault.

``RESULT`` reads pass, intermittent or complete only from a record of a run
that ended. The guard sets the record at the edge at which ``RESULT`` leaves
running at the end of a run, and keeps it in two forms built apart, a flag
and its complement on the guard's second copy of the cause path. ``START``,
a ``LOG_CLEAR`` that clears the result and ``rst_n`` clear both. Where the
classes and causes would give pass, intermittent or complete but the record
is not held in both forms, ``RESULT`` reads BIST fault. A disagreement of the
two forms in any cycle is a BIST fault with cause 21. No single stuck-at
fault in the guard's log, its error rails or the ``RESULT`` bits of its
output to the register file therefore makes ``RESULT`` read pass,
intermittent or complete before a run, after ``LOG_CLEAR`` or during a run.

``RESULT`` leaves running within a bound of the run's end whatever the log's
own run flags show. A cycle in which ``RESULT`` would read running while the
sequencer's state and the isolation unit's state have both been idle for the
32 cycles before it is a BIST fault with cause 21, and ``RESULT`` reads BIST
fault and the error is set at most two cycles later. A fault-free run leaves
running within a few cycles of both units going idle, so it never meets this
check. Seen with no run in progress, it is logged like any BIST fault
outside a run. Cause 21 is kept until ``rst_n``, like cause 20 and the
change check of cause 19.

Reset of one domain
-------------------

``rst_n`` alone resets the controller. While it is asserted and until the
synchronizer releases it, the outputs take safe values: both partition clocks
run functionally, ``scan_en``, ``clamp_en``, ``rh_req`` and ``otp_req`` are
low, every ``q_reqn`` is high, ``tp_en`` is zero and ``tp_mode`` low,
``apb_pready`` is low, and the error pair is ``(0, 1)``. The log and configuration return to their reset values. The
integrator must reset the partition together with ``rst_n``, because a run in
progress is dropped without its exit sequence. An APB transfer whose access
phase meets the reset waits (``apb_pready`` low) and completes once the
controller runs. A TAP request that was already held when ``rst_n`` released
is acknowledged and dropped, never executed after the release, and the TAP
sees it complete with ``ERROR`` set and ``RDATA`` 0, or, when the ``clk`` side
had served it before the reset, possibly with that answer (see `TAP`_).

``rst_b_n`` alone stops the ``clk_b`` toggle. Once the block has seen the
toggle running, a missing toggle is a lost ``clk_b`` phase, a BIST fault: in a
run the exit follows, and with no run active it is logged. A lost phase is a
level: while the toggle is missing, or runs on other ``clk`` edges than those
learned after ``rst_n``, ``LOG_CLEAR`` logs cause 17 again. The phase is
learned again only after ``rst_n``. A run that reaches the clock takeover
while the toggle has never been seen also ends with a lost ``clk_b`` phase,
because the test clocks cannot be placed.

``trst_n`` alone resets the TAP: the controller goes to Test-Logic-Reset, the
instruction becomes ``IDCODE``, and ``BUSY``, ``OVERRUN``, ``ERROR`` and
``RDATA`` are cleared. An access in flight is either served once on the
``clk`` side or not at all (the order with the reset is free), its answer is
lost, and no access reaches the register file that the TAP did not request. A
run continues and its result stays readable. The TAP stays in
Test-Logic-Reset for the first two ``tck`` rising edges after ``trst_n``
rises, so a tester holds ``tap_tms`` high for those edges. An access right
after that is served normally.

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
   * - ``START`` while a port is not in ``Q_RUN`` (an earlier handshake is
       still completing)
     - the run waits for the port before any ``q_reqn`` falls, bounded by
       ``WDOG_QCH``. A port still out of ``Q_RUN`` at the bound ends the run
       as a BIST fault, cause 4, without any request.
   * - ``START`` while an OTP read of an earlier run is unanswered
     - the run issues no read until that answer comes and drops it. No answer
       within ``WDOG_OTP`` cycles of ``START`` ends the run with cause 5.
   * - ``ABORT`` during quiesce, before every port accepted
     - quiesce cancel, aborted, cause 18. An ``ABORT`` within the
       synchronizer delay of the last accept ends either way, with the cause
       of the way taken.
   * - ``ABORT`` during the windows or the capture window
     - exit at the next pulse boundary, aborted, cause 1
   * - ``ABORT`` from the flush window's last shift until the exit
     - aborted (cause 1) or ignored as during the exit. When the last compare
       orders a retry, aborted, and the retry does not run.
   * - ``ABORT`` during the exit
     - ignored, the run keeps the class it had
   * - ``ABORT`` at the end of a diagnostic re-run (``DIAG_RUN``,
       ``DIAG_CLEAN``)
     - An ``ABORT`` whose access phase is at or before the shift edge of the
       re-run's last unload leaves both bits clear. One after the next shift
       edge, or after ``scan_en`` has fallen for the exit, leaves them as the
       re-run set them. Between those, either outcome is allowed.
   * - ``ABORT`` during a quiesce cancel that a deny or a BIST fault started
     - ignored, the run keeps the class and causes it had (cause 18 is not
       added)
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
   * - TAP ``REG_ACCESS`` Update-DR while the previous access is in flight
     - the update is dropped and ``OVERRUN`` is set
   * - push into the fail FIFO and a read of ``FIFO_POP`` in one cycle
     - the read sees the FIFO before the push (see `Diagnostics`_)
   * - a record's override entries or diagnostic word late
     - the window that needs them waits before its first shift
   * - droop warning in manufacturing mode
     - aborted, cause 3, normal exit
