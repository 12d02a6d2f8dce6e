Verification plan
=================

The block is verified at two levels. Every unit has its own self-checking
SystemVerilog testbench under Verilator, with a bound checker module carrying
the unit's concurrent assertions. The top level runs in a C++ Verilator
harness against a transaction-level reference model of the whole subsystem.
The model and the top-level tests were written from the interface
specification and the top level's ports only, without reading the RTL. Where
model and RTL disagreed, the specification decided which one was changed.

Expected values never come from the design. Unit testbenches compute them
with their own implementation of the specification (the ring generator as a
polynomial product, for example), and the top-level tests take them from the
reference model. The ring generator and MISR polynomials and sequences are
also checked with the Python ``galois`` package, independently of the C++
model.

Environment
-----------

The top-level harness drives ``clk`` at 320 MHz, ``clk_b`` at 160 MHz aligned
to it and an unrelated ``tck``. It contains:

* the partition model: 512 chains of programmable length in two clock
  domains, clocked by ``part_clk_a`` and ``part_clk_b``, a pseudo-random
  next-state function with paths inside and across the domains, X sources at
  declared flops driven with random values, stuck-at and transition faults
  active over a chosen range of captures, and as many partition-side
  scan-enable stages as the build's ``SCAN_EN_PART_STAGES``;
* test points in that model, declared like the X sources: a net is the AND
  of chosen flops and is XORed into the capture of a target flop, or reaches
  no flop at all. A control point of group ``g`` forces some of the net's
  inputs to 1, and an observe point of group ``g`` folds the net into a
  target flop. Either acts only while ``tp_en[g]`` and ``tp_mode`` are high
  at the capture edge and, for a control point that reads a data flop, while
  that flop holds 1. A fault can sit on a net's output, so a test can hide a
  fault from random patterns and show it only under a point's enable;
* an OTP model serving an image built by the reference model, with
  programmable latency, bit errors in chosen words and a no-answer mode;
* a Q-channel model per bus port (accept, deny or no answer, with one
  latency for the answer and another for the return to ``Q_RUN``), a reset
  controller model (acknowledge latency, or never) and a droop source;
* an APB4 driver and a cycle watchdog per test;
* a tester model for manufacturing mode, which drives ``tester_si`` and
  strobes ``tester_so`` (see `Tester model`_).
* a JTAG driver that runs ``tck`` at a chosen rate and phase against
  ``clk`` and can stop it anywhere, and a remote_bitbang server on
  127.0.0.1 through which OpenOCD drives the TAP. The driver checks every
  ``tck`` edge against its own copy of the TAP controller: ``tap_tdo_en``
  high exactly in Shift-IR and Shift-DR, and ``tap_tdo`` changing only on a
  falling ``tck`` edge.
* a record of ``chain_si`` at every shift edge, window by window, with the
  transitions per shift and per 64-chain group, for the low-toggle checks;
* read access to the design's flops by hierarchical name through VPI, for the
  injection tests and the self-fault run only. The testbench build makes the
  flops public (``--vpi`` and a Verilator configuration file in ``dv/top``),
  which changes nothing in the design.

The harness is built twice. The first build has the shipped parameters and
runs every top-level test. The second has ``SCAN_EN_PART_STAGES`` = 2 and
``NUM_QPORTS`` = 3, given to ``uvl_top`` and to the harness alike, and runs
the tests of ``dv/top/tests_config.txt`` (results ``top-config/NAME``): the
Q-channel waits for ports outside ``Q_RUN``, the OTP reads left unanswered
across runs, ``bist_short`` and ``abort_quiesce``. It leaves no coverage
counts. Tests that build their run settings without the common helper keep
the model's one scan-enable stage, so they run in the first build only.

The partition model captures 64 flops at a time. ``partition_selftest``
compares it with a flop-by-flop reference that draws the same gates, on 160
random configurations whose nets, test points, faults and X sources share
flops, after every capture edge and every run of shifts.

The OTP model also serves the override and diagnostic tables that the
reference model places in the image, and its latency can be set per word, so
that a test can make one table late and nothing else.

Every cycle the harness checks the partition-side invariant: from the first
shift pulse until the reset handoff completes, ``clamp_en`` is high and every
``q_reqn`` is low. It also checks the shift and capture timing, the exit
order, the OTP port protocol and the test-point ports (see `Test-point
monitor`_). Each port model flags a ``q_reqn`` fall that finds it outside
``Q_RUN`` (``q_acceptn`` low or ``q_deny`` high), which AMBA Q-channel
forbids. The port then finishes its return and answers the request only
after it, and ``clamp_en`` may rise only once every port has accepted the
request in force, so an answer left from an earlier handshake never counts.

After a deliberate upset inside the block the timing, OTP and ``Q_RUN``
checks and the design's own assertions are printed as notes, because the
specification then promises detection and the exit, not the slot timing or
the port protocol. The quiesce and clamp invariant (with the accept before
``clamp_en``), the exit order, the test-point rules and the error pair stay
errors.

The harness also records ``tp_en`` and ``tp_mode`` as each capture pulse
sees them, with a flag for a train in which either changed, and hands both
to the partition model before the pulse. The partition therefore captures
with the RTL's own enables, and a wrong word shows up as a signature
mismatch against the model, which applies the record's word.

Reference model
---------------

The model in ``dv/model`` predicts every result of a run from the
configuration, the OTP records and the partition model. It is written at the
level of windows and slots, not cycles, so timing that the specification
leaves free (OTP latency, a record wait, a droop pause) does not enter it.

In BIST mode it runs the windows as the specification orders them, with
retries, the per-interval masks and the override entries of each record's
table, the low-toggle groups chosen by the 8-bit selector, and the diagnostic
re-run of a failing interval. For a re-run it gives the folded signature and
the 32 group parities of every pattern, the fail FIFO entries in push order,
the 16 entries kept and the drop count, and ``DIAG_RUN`` and ``DIAG_CLEAN``.
A record whose override table breaks a rule is predicted as a BIST fault with
cause 9, and the classes of such a run are not predicted. The model also
tracks which MISR bits an unmasked X reaches, so a test can tell a real
mismatch from one caused by an X.

Every capture uses the test-point word of the interval whose pattern it
loaded, so the boundary window before a retry or a re-run still captures with
the next interval's word, and the retry or re-run applies its own word again.
The model sets the partition's enables to that word with ``tp_mode`` high
before each capture, and lists the word of every capture and of every window
(the flush window keeps the last interval's word), which the tests compare
with the ports. In the image the word is bits [15:0] of record word 11. In
manufacturing mode every capture takes ``TP_ENABLE``. A helper reports the
groups that every interval of an image enables, which the specification
forbids, and the test-point tests refuse such an image.

The image builder places override and diagnostic tables after the records,
can break a table in each of the four ways the specification forbids
(unsorted, a repeated group, a pattern beyond ``PATTERN_LAST``, stray bits),
and fills diagnostic tables from the fault-free partition.

In manufacturing mode the model lays out the slot frame (sync, warm-up, shift
and capture slots), steps the ring with the injected channels, applies the
``MFG_MASK`` base and the ``MFG_OVR`` entries, and gives the expected
``tester_so`` of every slot with the bits an X reaches marked. Compressed
patterns are computed from test cubes, which are care bits at chain positions
drawn at random or set on the fan-in of a stuck-at fault. The model solves
the GF(2) equations of the ring, the injection and the phase shifter for the
8 channel streams, which inject from the first warm-up slot (slot 8) on.
Because the ring is shared by every pattern, we solve pattern by pattern with
the ring state carried.
Pattern ``w`` is solved over the injections of its own window and of the
window before it, with that pattern's equations kept, and the earlier window
is fixed once pattern ``w`` is solved. Chains shorter than 16 flops inject
fewer than 128 bits a window, so there the free injections reach back over
as many windows as it takes to have 128. A cube that cannot be encoded is
dropped whole and reported.

The model, the fault-flow pattern dumper and the solver read the
phase-shifter and compactor tables from ``dv/model/uvl_tables.h``. The table
generator ``scripts/gen_tables.py`` writes that file together with the RTL
table package, so the model never takes a table from the RTL.

``make test-model`` runs two checks. ``model_selftest`` compares the model
with separate computations: a flat walk of each pattern through the
partition model for signatures and diagnostic words with overrides and
low-toggle, the selector against a polynomial product and the example in the
specification, FIFO contents against the flat walk of a faulty partition,
and the solver's streams re-simulated through a separate ring walk and the
partition model, which must load every care bit. For the test points it
checks the gates of a control and an observe point flop by flop, with faults
on the net and X in the data flop, and then whole runs:

* a partition without points gives the signatures of the release 1.0
  model, which the test keeps as constants, and a partition with points and
  every word zero gives the signatures it has without them;
* a word changes only the signature of its own interval, a group without
  points changes nothing, and the signatures with a different word in each
  interval equal the flat walk;
* a stuck-at 0 behind a 12-input AND passes with every word zero and fails
  in the interval that enables its control point, and a stuck-at 1 on a net
  that reaches no flop fails only through its observe point;
* a retry and a diagnostic re-run apply their interval's word again, with the
  window words in the specification's order, and the diagnostic tables depend
  on the words;
* in manufacturing mode the partition without points gives the tester
  outputs of the release 1.0 model, ``TP_ENABLE`` at 0 gives the outputs of
  the partition without points, and a group that is on changes them.

For top-up intervals the model reads word 12 and the stream of every
record, applies the rules of the top-up word and the left-over check (a
broken one is predicted as a bad record, cause 9), and gives the chain
inputs of every shift of a deterministic pattern from ``SEED`` and the
stream, ``R' = step(R) XOR inject`` with the chains loaded from ``R'``,
and of the pseudo-random tail from the ring that the last deterministic slot
left. Retries and re-runs load the same patterns again. It predicts
``STREAM_STATUS`` after a run that ends normally and the OTP rates of the
specification from the window length. The top-up solver takes one test cube
per deterministic pattern and solves over GF(2) for ``SEED`` and the
``D*L*C`` stream bits together, with the elimination of the manufacturing
solver. It tries ``C`` = 1, 2, 4 and 8 in turn and keeps the smallest that
encodes every cube, and it can leave a cube out, or split it over two
patterns, when none does. Free bits take random values and the left-over
bits of the last word are 0. The harness checks every care bit of every
encoded cube at the chain loads, independently of the signature.
``model_selftest`` compares the chain loads with a ring kept as a bit array
and stepped bit by bit with the injection, for ``L`` = 1, 5 and 16 and every
``C``, and the signature of a top-up interval with an independent walk
through the partition model. It re-simulates the solver's seed and stream
through that ring for every ``C`` and checks that every care bit is loaded
and that the next smaller ``C`` does not encode the set the solver picked,
and it checks each rule of
word 12 at its edges, the left-over mask, the image scan, a retry that
reloads the patterns, the rates of 39, 34, 27 and 19 cycles, and
``STREAM_STATUS``.

``galois_check.py`` checks
the ring, MISR and selector polynomials (``x^8 + x^4 + x^3 + x^2 + 1``,
primitive, period 255) and their sequences with the ``galois`` package.

Table separation and encoding
-----------------------------

``make table-figures`` measures the tables on the model. It counts the
chain pairs whose phase-shifter outputs repeat each other within 2,000 ring
steps, the pairs that repeat within a 200-shift window whatever the tester
injects, and the chain pairs and distances at which two single-chain errors
cancel in the MISR within a 200-shift unload. It then solves one random test
cube per pattern in 64 runs of 64 patterns at ``L = 200`` (4,096 cubes for
each care-bit count) and counts the cubes that the solver encodes. A cube
has its care bits at distinct random flops with random values.

.. list-table::
   :header-rows: 1

   * - Figure
     - Earlier tables
     - Generated tables
   * - Chain pairs repeating within 2,000 ring steps
     - 5,508
     - 0
   * - Chain pairs repeating within 200 shifts whatever the streams
     - 224
     - 0
   * - Chain pairs and distances cancelling within a 200-shift unload
     - 8,716
     - 0
   * - of them neighbouring chains one shift apart
     - 488
     - 0
   * - Cubes encoded, 20 care bits per pattern
     - 4,095 of 4,096 (99.98%)
     - 4,096 of 4,096 (100%)
   * - Cubes encoded, 40 care bits per pattern
     - 4,084 of 4,096 (99.71%)
     - 4,096 of 4,096 (100%)
   * - Cubes encoded, 60 care bits per pattern
     - 4,070 of 4,096 (99.37%)
     - 4,096 of 4,096 (100%)

The earlier tables gave chain ``r`` of group ``g`` the ring bits ``r``,
``r+3+2g`` and ``r+23+5g`` and the MISR inputs ``r``, ``r+1+g`` and
``r+9+7g`` (modulo 64). A chain whose three taps avoid the injected and
feedback ring bits then repeats its neighbour one shift later whatever the
tester sends (chain 286 repeats chain 285), so a cube that wants different
values on such a pair cannot be encoded. The lost cubes grow with the care
bits because more of them land on such pairs. With the generated tables no
such pair is left, and ``model_selftest`` checks that all three counts are
zero, each against a brute-force walk of the outputs or the MISR, and that a
cube with opposite values on chains 285 and 286 one shift apart encodes.
The earlier figures were measured with the same tool compiled against a copy
of ``uvl_tables.h`` written from the earlier formulas.

Tester model
------------

The tester in ``dv/top/tester.cpp`` behaves like a production tester. Until
it has found the sync sequence it drives random bits on ``tester_si``. It
aligns at the edge where the first ``0xA5`` on ``tester_so`` turns into
``0x5A``, which is ``E_1 + 2`` and fixes ``E_0``. From then on it keeps its
own grid of 4 ``clk`` edges and never follows the block's strobes. From slot
8 on, the bits of slot ``n`` are driven from the edge before ``E_n`` until
``E_n + 2``, and the edge ``E_n + 3`` as well as every sync slot get random
bits, because the block must ignore ``tester_si`` there. The value of slot
``n`` is strobed at ``E_n + 4``, halfway through the window in which
``tester_so`` holds it. Every strobed bit is compared with the model, the
sync words and the zero warm-up slots included. Bits that the model marks as
X are skipped and counted. A change of ``tester_so`` anywhere but at
``E_n + 2``, or a ``tester_so`` other than 0 before the first sync slot, is an
error.

Test-point monitor
------------------

``dv/top/tp_monitor.cpp`` checks ``tp_en`` and ``tp_mode`` after every
rising ``clk`` edge of every top-level test against the integration rule of
the specification. It follows the partition clocks itself. They count as
under test control from the takeover gap (``clamp_en`` high and no pulse for
four ``clk`` cycles on ``part_clk_a`` and two B edges on ``part_clk_b``)
until the first pulse of the handback (after ``rh_req`` has risen, with
``rh_ack`` high), a run of five ``part_clk_a`` pulses, which no capture
train gives, or a fall of ``clamp_en``. The rules are:

* While ``rst_n`` is low both outputs are low.
* ``tp_mode`` is high only with ``clamp_en`` high, the clocks under test
  control and the handoff not yet complete (``rh_req`` has not fallen). It
  must be low at the first functional pulse and in the three cycles before it.
* A nonzero ``tp_en`` needs ``clamp_en`` high, every ``q_reqn`` low and the
  run's windows open, which is from the first shift under test control until
  ``rh_req`` rises.
* A new word appears only in a cycle with ``scan_en`` high in it and in the
  cycle before, and a shift edge follows on the next edge. A word that no
  shift follows (an ``ABORT`` or a retry order meeting the commit edge) must
  see no partition clock pulse before ``tp_en`` changes again.
* A clear with ``scan_en`` low must be the exit's first step: no pulse and no
  new word may follow before ``rh_req`` rises, and ``rh_req`` must rise
  within 256 cycles.
* When ``rh_req`` rises ``tp_en`` is zero, and it was not cleared later than
  the exit's ``scan_en`` fall, apart from the clear of the safe state on the
  ``rh_req`` edge itself.
* A control point is never enabled (``tp_mode`` and a ``tp_en`` bit both
  high) while the clocks run functionally, after the handoff or with
  ``clamp_en`` low.

A test that holds a ``tp_en`` bit through VPI turns off the rules on the word
itself, and the ``tp_mode`` and control-point rules stay. The monitor also
keeps every change of ``tp_en`` with its cycle and counts the cycles with
``tp_mode`` high and with a point enabled, which the test-point tests read.

Requirements and their tests
----------------------------

Every requirement that can be seen at the ports is listed below with the
section of the interface specification that defines it and the top-level
tests whose code checks it. A name ending in ``*`` stands for the family of
seeds or variants in the list. Besides the named tests, the harness checks
the shift and capture timing, the clock handover gaps, the exit order, the
OTP port protocol, the Q-channel rules and the quiesce and clamp invariant in
every cycle of every test, and the test-point monitor checks ``tp_en`` and
``tp_mode``. ``dv/known_failures.txt`` lists no test at present.

.. list-table::
   :header-rows: 1

   * - Requirement
     - Specification section
     - Tests
   * - ``uvl_seq``: interval, pattern and shift counts, launch-on-capture
       with 1 to 4 pulses per domain, the record's settings taking effect at
       the interval boundary
     - Normal operation, Capture window, Windows, intervals and the tag
     - ``bist_l200``, ``bist_random*``, ``capture_sweep``,
       ``transition_fault``, ``multi_interval_xmask``, ``status_during_run``,
       ``tp_words_per_interval``
   * - ``uvl_occ``: glitch-free shift and capture pulses, stagger across
       domains, handover between functional and test clocks
     - Shift timing, Capture window, Entry, Exit
     - ``capture_sweep``, ``mfg_capture_sweep``, ``abort_launch_capture``,
       ``droop_launch_capture``, ``reset_rst_n_inputs``, ``tp_applied``
       (``tp_mode``)
   * - ``uvl_prpg``: ring generator and phase shifter, reseed per interval,
       low-toggle shift
     - Datapath, Windows, intervals and the tag, Low-toggle shift
     - ``low_toggle*``, ``droop_retry``, ``sig_each_interval``, every BIST run
       test through its signatures
   * - ``uvl_decomp``: tester channels injected into the ring
     - Manufacturing mode
     - ``mfg_compressed_l200``, ``mfg_compressed_short*``, ``tap_mfg_run``
   * - ``uvl_xmask``: per-interval masks, per-pattern overrides, masks
       switched with the unload
     - X-masking, Windows, intervals and the tag
     - ``multi_interval_xmask``, ``xmask_ovr_*``, ``xmask_table_*``,
       ``mfg_override``, ``mfg_x_unmasked``
   * - ``uvl_compact``: 512 to 64 into the MISR, 512 to 8 to the tester
     - Datapath, Manufacturing mode, Errors and classification
     - ``partition_fault``, ``alias_neighbour_chains``, ``mfg_fault*``,
       ``mfg_compressed_*``, ``parity_compact_*``
   * - ``uvl_misr``: signature per interval, per-pattern signature of a
       re-run, parity-predicted duplicate
     - Datapath, Diagnostics, Errors and classification
     - ``sig_each_interval``, ``diag_stuck``, ``diag_two_faults``,
       ``inject_misr_bit``, ``parity_misr_snapshot_tag``
   * - ``uvl_store``: OTP reads, SECDED, uncorrectable words reported
     - Read port, SECDED code, Image format
     - ``otp_single_bit``, ``otp_double_bit``, ``otp_read_error``,
       ``otp_secded_corners``, ``otp_prefetch_error``, ``otp_table_no_answer``,
       ``otp_bad_header``,
       ``record_index``, ``record_stagger7``, ``reset_phase_record_*``,
       ``otp_slow``, ``otp_stray_answer``, ``otp_header_ok_start``,
       ``otp_lost_header``, ``otp_lost_read_late``, ``otp_order_overrides``,
       ``otp_read_spacing``,
       ``tp_word_single_bit``, ``tp_word_double_bit``, ``tp_otp_double_bit``
       (record word 11)
   * - ``uvl_guard``: watchdogs, one-hot states, PRPG parity, low-toggle
       selection and capture-train checks, retry, classification, sticky log
     - Errors and classification, Retry
     - ``progress_timeout``, ``progress_fault_free``,
       ``progress_table_wait``, ``otp_no_answer``, ``otp_carried_timeout``,
       ``inject_*``,
       ``retry_intermittent*``, ``retry_fail``, ``retry_replay_*``,
       ``error_first_fail``, ``log_sticky``, ``tp_stuck_bit``,
       ``tp_stuck_all_ones``, ``tp_seq_upset``, ``tp_mode_stuck``,
       ``tp_change_*``, ``tp_commit_*``, ``status_report_stuck_high``,
       ``status_report_stuck_low``, ``status_seq_fault_window``,
       ``safe_state_status``, ``spec_*``, ``gap_*``, ``guard_pipeline_*``,
       ``check_*``, ``probe_*``, ``run_record_*``
   * - ``uvl_isol``: quiesce, clamp order, scan enable, reset handoff, droop
       pause
     - Isolation (Entry, Quiesce cancel, Exit, Droop)
     - ``qdeny``, ``qdeny_no_answer``, ``abort_quiesce_no_answer``,
       ``qdeny_no_wake``, ``cancel_wake_timeout``, ``deny_late_silent_port``,
       ``abort_late_silent_port``, ``deny_answer_at_bound``,
       ``qch_timeout``, ``qch_wake_timeout``, ``qch_wake_slow``,
       ``qch_ready_timeout``, ``qdeny_ready_wait``,
       ``abort_cancel``, ``abort_cancel_bist_fault``, ``rh_ack_never``,
       ``rh_ack_stuck``, ``droop_*``
   * - ``uvl_access``: APB and TAP views, run lock, ownership
     - Registers, Ownership and the run lock, TAP
     - ``registers``, ``registers_mfg``, ``apb_refusal``, ``apb_serving_phase``,
       ``log_clear_end_race``,
       ``tap_refusal``, ``tap_ownership_random*``, ``tap_same_cycle_start``,
       ``tp_enable_access``, ``wdog_minimum_writes``, ``run_lock_*``,
       ``run_record_result_field``, ``run_record_none_with_error``
   * - ``uvl_diag``: re-run of a failing interval, fail FIFO
     - Diagnostics
     - ``diag_*``
   * - APB4 slave
     - Registers, Reset of one domain
     - ``registers``, ``registers_mfg``, ``apb_refusal``, ``reset_apb_meets_rst_n``,
       ``reset_apb_traffic``, ``reset_apb_other_domains``, ``reset_phase_apb_*``
   * - IEEE 1149.1 TAP with ``REG_ACCESS``
     - TAP
     - ``tap_idcode_bypass``, ``tap_tck_40mhz``, ``tap_tck_slow``,
       ``tap_tck_stop``, ``tap_openocd``, ``tap_mfg_run``
   * - Tester channels
     - Manufacturing mode
     - ``mfg_*``
   * - Chain inputs and outputs, pipelined scan enable
     - Shift timing, Capture window
     - harness checks, ``capture_sweep``, ``low_toggle*``
   * - Test points controlled from the sequencer, later work in the
       requirements: ``tp_en`` from ``uvl_seq`` and ``tp_mode`` from
       ``uvl_occ``, record word 11, ``TP_ENABLE`` and ``TP_APPLIED``,
       cause 19
     - Test points, Image format, Registers, Errors and classification
     - the test-point monitor in every test, the ``tp_*`` tests (see `Test
       plan`_), unit tests ``seq``, ``occ``, ``guard``, ``store`` and
       ``access``, ``make formal`` (``tp``, ``occ``)
   * - Deterministic top-up patterns stored compressed in OTP, later work
       in the requirements: record word 12, the stream, its buffer and
       waits, causes 22 and 23, ``STREAM_STATUS``
     - Deterministic top-up intervals, Image format, Registers, Errors and
       classification
     - the ``topup_*`` tests (see `Test plan`_), unit tests ``store``,
       ``seq``, ``decomp`` and ``guard``, ``make test-model``
   * - Watchdog minimums, a write below one refused
     - Registers
     - ``wdog_minimum_writes``, unit test ``access``, ``make formal``
       (``access``)
   * - No fault-free run ends as a BIST fault at any legal watchdog value
       with responders that answer at once
     - Registers, Errors and classification
     - ``progress_fault_free`` (every watchdog at its minimum),
       ``progress_table_wait``
   * - Q-channel quiesce and clamp enable
     - Entry, Quiesce cancel, Exit
     - ``qdeny``, ``qch_*``, ``abort_quiesce``, ``abort_cancel*``,
       ``qdeny_no_answer``, ``qdeny_no_wake``, ``abort_quiesce_no_answer``,
       ``cancel_wake_timeout``, ``deny_late_silent_port``,
       ``abort_late_silent_port``, ``deny_answer_at_bound``
   * - Reset handoff
     - Exit
     - ``rh_ack_never``, ``rh_ack_stuck``, ``tp_rh_ack_never``, harness exit
       order in every run
   * - Droop warning
     - Droop, Manufacturing mode
     - ``droop_*``, ``mfg_droop*``, ``diag_droop``
   * - OTP read port
     - Read port
     - ``otp_*``, ``reset_rst_n_otp``, ``reset_rst_n_inputs``,
       ``tp_word_*``
   * - Dual-rail error output
     - Errors and classification
     - every run test (``expect_error_pair``), ``error_first_fail``,
       ``log_sticky``, ``probe_sticky_*`` and ``probe_parity_idle`` (every
       cycle through ``LOG_CLEAR``); unequal rails in unit test ``guard``
   * - A fault-free run matches the model's signature in every mode and
       interval
     - Datapath, Manufacturing mode
     - every run test (``SIG_*``, ``CLASS_*``, ``RESULT``),
       ``sig_each_interval`` (every interval's value), ``mfg_compressed_*``
       (every strobed tester output), ``tp_*`` with test-point words,
       ``tp_mfg``
   * - No X reaches the MISR while the masks cover the X map
     - X-masking
     - ``multi_interval_xmask``, ``xmask_ovr_*``, ``stress_random*``, with
       random values on the X sources
   * - Quiesced and clamped from the first shift until the handoff completes
     - Exit
     - harness, every cycle of every test
   * - A partition out of reset or with functional clocks never sees a test
       point act, even with a ``tp_en`` bit stuck at 1
     - Test points
     - test-point monitor, every cycle of every test, ``tp_stuck_all_ones``,
       ``tp_seq_upset``, ``tp_rh_ack_never``, ``tp_rst_n_mid_run``,
       ``tp_qdeny``
   * - Abort between the launch and capture pulses
     - Requests that meet
     - ``abort_launch_capture``, ``mfg_abort_launch_capture``
   * - X source in a chain whose mask belongs to the previous interval
     - Windows, intervals and the tag
     - ``multi_interval_xmask``, ``xmask_ovr_boundary``
   * - Reseed that coincides with a droop pause
     - Droop, Requests that meet
     - ``droop_reseed``
   * - APB and TAP requesting a run in the same cycle
     - Requests that meet
     - ``tap_same_cycle_start``
   * - Mismatch that passes on retry, reported as intermittent
     - Retry
     - ``retry_intermittent*``
   * - Fault coverage on the reference partition (92% stuck-at, 80%
       transition)
     - Test points (the integration rule), a requirement on the patterns
     - ``make fault-coverage``: met with the test points and the interval
       words of "Reference partition and fault coverage" (section Test-point
       words), 94.59% stuck-at and 82.52% transition. With the points tied
       off (``make fault-coverage FAULT_TP=0``) 86.00% and 47.88%, as in
       release 1.0
   * - Self-check or mismatch for 90% of the stuck-at faults of the
       sequencer, PRPG, compactor and MISR
     - none, a requirement on the self-checks
     - ``make self-fault`` (missed), ``selffault_reference`` (the campaign's
       reference run on the RTL against the model)
   * - At most 16 cycles of capture overhead per pattern
     - Capture window
     - ``capture_sweep``, ``mfg_capture_sweep``
   * - Abort or BIST fault to ``rh_req`` within 256 cycles
     - Exit
     - ``abort_*``, ``mfg_abort_*``, ``inject_*``, ``otp_double_bit``,
       ``otp_prefetch_error``, ``reset_phase_record_*``,
       ``tp_abort_launch_capture``, ``tp_otp_double_bit``,
       ``tp_word_double_bit``, ``tp_stuck_bit``,
       ``tp_stuck_all_ones``, ``tp_seq_upset``, ``tp_mode_stuck``,
       ``progress_timeout``, ``parity_*``, ``guard_pipeline_toggle``,
       ``probe_*``; ``make formal`` (``abort``)
   * - ``rst_n`` alone, in mid-traffic, and an access right after it
     - Reset of one domain
     - ``reset_rst_n``, ``reset_rst_n_random*``, ``reset_rst_n_start``,
       ``reset_rst_n_otp``, ``reset_rst_n_inputs``, ``reset_apb_meets_rst_n``,
       ``reset_phase_apb_*``, ``tap_rst_n_mid_access``, ``tap_rst_n_held``, ``tap_first_after_reset``,
       ``mfg_reset_rst_n``, ``tp_rst_n_mid_run``
   * - ``rst_b_n`` alone, in mid-traffic, and an access right after it
     - Reset of one domain
     - ``reset_rst_b_n``, ``reset_rst_b_n_idle``, ``reset_rst_b_n_held``,
       ``reset_apb_traffic``, ``reset_apb_other_domains``,
       ``tap_first_after_reset``, ``mfg_reset_rst_b_n``
   * - ``trst_n`` alone, in mid-traffic, and an access right after it
     - Reset of one domain
     - ``reset_trst_n``, ``reset_apb_traffic``, ``reset_apb_other_domains``,
       ``tap_trst_mid_access``, ``tap_trst_n_scans``,
       ``tap_first_after_reset``, ``mfg_reset_trst_n``

The specification gives ``STATUS.INTERVAL``, ``STATUS.PATTERN`` and
``STATUS.ISOLATED`` by name only, so ``status_during_run`` checks no more
than their ranges, order and the isolation while the partition shifts.

Test plan
---------

.. list-table::
   :header-rows: 1

   * - Area
     - Tests
   * - One interval end to end, full and short chains
     - ``bist_l200``, ``bist_short``, ``bist_random``
   * - Partition faults
     - ``partition_fault`` (stuck-at), ``transition_fault``,
       ``fail_continue``, ``alias_neighbour_chains`` (flop ``p`` of chain 100
       and flop ``p-1`` of chain 101 inverted in every capture, so their
       errors reach the compactor one unload shift apart, must end as a fail)
   * - Intervals, reseed, masks, X sources
     - ``multi_interval_xmask`` (an X source in a chain masked only in the
       previous interval)
   * - Retry
     - ``retry_intermittent`` (a mismatch that passes on retry),
       ``retry_intermittent_p1`` (one pattern per interval, shortest capture
       window), ``retry_fail``, ``abort_retry_gap`` (an abort swept around the
       retry of the last interval), ``retry_intermittent_p1_l1`` (one shift
       per window, the retry in each of the first three intervals),
       ``retry_replay_abort`` and ``retry_replay_uncorrectable`` (an
       ``ABORT`` or an uncorrectable record word during the replay leaves the
       interval unclassified, with cause 0 and the stop's cause)
   * - Aborts and the 256-cycle bound
     - ``abort_quiesce``, ``abort_cancel`` (an ``ABORT`` while a deny's
       quiesce cancel wakes the ports is ignored), ``abort_takeover`` (clamp up, before
       the first shift), ``abort_entry_sweep`` (an ``ABORT`` 0 to 24 cycles
       after ``clamp_en`` rises, over the takeover and the settle before the
       first shift, each run ending aborted), ``abort_record_wait`` (the
       first window waiting for a late record), ``abort_shift``,
       ``abort_launch_capture`` (between the launch and capture pulses),
       ``abort_capture``, ``abort_flush``,
       ``abort_droop_pause``, ``abort_exit``, ``abort_random_*``,
       ``abort_bist_fault`` (an ``ABORT`` swept across an uncorrectable
       record word, logging the abort alone, both causes, or the fault alone
       when the ``ABORT`` meets the exit), ``abort_cancel_bist_fault`` (an
       ``ABORT`` before the ports answer and while they wake, in a quiesce
       cancel that a bad header started, is ignored)
   * - Q-channel
     - ``qdeny``, ``qch_timeout``, ``qch_wake_timeout``, ``qch_wake_slow``
       (the run stays active and refuses ``START`` until a slow port has
       woken), ``qdeny_no_answer`` (one port denies 7 to 190 cycles into the
       wait and the other never answers, so the cancel runs into the
       Q-channel timeout, which clamps and takes the exit, aborted with
       causes 2 and 4), ``abort_quiesce_no_answer`` (the same with an
       ``ABORT`` in place of the deny, causes 1 and 4), ``qdeny_no_wake`` (a
       deny's cancel whose other port never wakes ends aborted without clamp,
       nothing clamps afterwards and the next run passes),
       ``cancel_wake_timeout`` (the same case, checked for four times the
       safe-state delay after the run), ``deny_late_silent_port`` and
       ``abort_late_silent_port`` (a deny 150 cycles or an ``ABORT`` 130
       cycles into a quiesce that the other port never answers, ``WDOG_QCH``
       200, end in the exit with ``rh_req`` at most 256 cycles after the
       timeout, and the next run after ``LOG_CLEAR`` passes),
       ``deny_answer_at_bound`` (after a deny, the other port accepts 192 to
       224 cycles after the ``q_reqn`` fall with ``WDOG_QCH`` 200. Every
       run ends either as a cancel with cause 2 alone or in the timeout exit
       with causes 2 and 4, never in the safe state, and a later accept never
       gives a cancel), ``qch_rerequest_*`` (a run leaves one port outside
       ``Q_RUN``, slow to raise ``q_acceptn`` after a wake-up timeout or slow
       to drop ``q_deny`` after a cancel, and ``LOG_CLEAR`` and ``START``
       follow. ``START`` waits with ``q_reqn`` high. A port back at least 8
       cycles inside ``WDOG_QCH`` of ``START`` gives a request within 16
       cycles of its return and a pass. A port still out
       at least 8 cycles past the bound ends the run as a BIST fault with
       cause 4 alone, within 8 cycles of the bound, and an ``ABORT`` 30
       cycles into the wait ends it as aborted with cause 18 alone. Neither
       ending lowers ``q_reqn``, clamps or raises ``rh_req``, the partition
       stays functional for 512 cycles after it, and the next run passes),
       ``qch_ready_timeout`` (a port slow to wake after the
       first shift makes the exit's wake-up time out with ``WDOG_QCH`` 60,
       and the next run, started while the port still holds ``q_acceptn``
       low, ends as a BIST fault with cause 4 and no ``q_reqn`` fall, clamp
       or handoff, and a run after the port's return passes),
       ``qdeny_ready_wait`` (a denying port drops ``q_deny`` only 400 cycles
       after the cancel raised ``q_reqn``, and the next run lowers ``q_reqn``
       three cycles after the port is back in run and passes)
   * - Droop
     - ``droop_shift``, ``droop_reseed`` (a reseed that coincides with a
       pause, the warning raised at the interval's last shift so that the
       pause holds the slot boundary that reseeds), ``droop_capture`` (a
       warning in the capture train before a reseed),
       ``droop_launch_capture`` (the train under way completes),
       ``droop_entry`` (a warning raised in the entry and still up when the
       windows begin, under and over ``LIMIT``),
       ``droop_flush``, ``droop_retry`` (a mismatch found during a pause, the
       retry starting after the resume), ``droop_outside_windows`` (a warning
       longer than ``LIMIT`` in the quiesce and in the exit is ignored),
       ``droop_limit``, ``droop_random_*``, ``droop_flicker`` (a warning that
       drops for less than ``RESUME`` keeps the pause, which resumes
       ``RESUME`` cycles after the last fall or aborts once it lasts
       ``LIMIT`` cycles)
   * - Capture overhead
     - ``capture_sweep`` (every legal pulse, order and stagger setting, each
       overhead at most 16 cycles). It runs four patterns per interval at
       ``L = 3``, so that the 12 reads of the next record fit in the interval
       and no window waits for a record, and every capture window shows its
       own setting's schedule.
   * - OTP
     - ``otp_single_bit``, ``otp_double_bit``, ``otp_read_error``,
       ``otp_no_answer``, ``otp_slow``, ``otp_bad_header`` (magic, version
       and record count, each cancelling the quiesce), ``record_stagger7``,
       ``record_index`` (a bad prefetched record), ``otp_table_no_answer``
       (an override word never answered while its window waits, an OTP
       timeout and the exit), ``otp_prefetch_error`` (an
       uncorrectable word of record 1 taken in interval 0, when it is read),
       ``otp_secded_corners`` (check bit 7 flipped and corrected, three data
       bits with syndrome 72 uncorrectable), ``otp_stray_answer`` (answers
       with no read outstanding ignored), ``otp_header_ok_start``
       (``HEADER_OK`` cleared by a manufacturing ``START`` and by a ``START``
       with a bad header), ``otp_carried_timeout`` (the header read, or the
       read of record 0 word 2, is never answered, and the two runs after it,
       with ``WDOG_OTP`` 1024 and 300, issue no read and end with cause 5
       within ``WDOG_OTP`` of their ``START``, and a run after ``rst_n``
       passes),
       ``otp_lost_header`` and ``otp_lost_record_word``
       (a read that is never answered times out in its own run, and the next
       run issues no read and ends with cause 5 within ``WDOG_OTP`` of its
       ``START`` through the normal exit), ``otp_lost_read_late`` and
       ``otp_lost_read_near_bound`` (that read answered 300 cycles after its
       request, or 32 cycles before the next run's bound, while the next run
       waits: the answer is dropped and the run passes),
       ``otp_abort_read_outstanding`` (an ``ABORT`` with a read outstanding
       that is answered within ``WDOG_OTP``, and a ``START`` before the answer:
       the run passes with no cause 5), ``otp_carried_start_sweep`` (an
       ``ABORT`` with a read that is never answered, then ``LOG_CLEAR`` and
       ``START`` with the ``START`` edge at each cycle from 8 before to 8
       after that read's own ``WDOG_OTP`` bound: nothing is logged between
       the runs, and every second run ends with cause 5 alone within 16
       cycles of ``WDOG_OTP`` after its ``START``, through the exit),
       ``otp_order_overrides`` and
       ``otp_order_diag`` (an OTP answering 46 cycles after each request at
       ``L = 200`` with eight override entries on every pattern, and a
       diagnostic re-run in the second: no record word is read while a table
       word of the next window is unread, and windows 2 to 7 of every
       interval's first attempt do not wait), ``otp_read_spacing`` (every
       read follows the previous response by one cycle while words are
       due). ``reset_phase_record_stagger7``,
       ``reset_phase_record_index`` and ``reset_phase_record_uncorrectable``
       put the bad word in word 0 of record 1 with an OTP latency of 1, so
       that it is answered in the last few edges before window 0's first
       shift. Each runs START on both ``clk_b`` phases with every Q-channel
       latency from 1 to 6, which moves window 0 by a B edge against the
       prefetch, and a good run of each setting places the first shift. Every
       setting must end in the BIST fault with the cause of ``scan_image``,
       ``rh_req`` within 256 cycles of the answer and the handoff complete,
       and the sweep must answer the word seven or eight edges before the
       first shift with START on each phase.
   * - Progress watchdog
     - ``progress_timeout`` (a sequencer stalled in mid-run by holding a bit
       of its slot phase, with ``WDOG_PROGRESS`` at its minimum of 64: the
       timeout comes no sooner than 64 cycles after the stall and ``rh_req``
       within 256 cycles of it), ``progress_fault_free`` (every watchdog at
       its minimum and responders that answer at once: BIST runs with
       override and diagnostic tables at ``L = 1`` and ``L = 200``,
       diagnostic re-runs of both intervals at ``L = 3``, a retry that
       passes, and manufacturing runs at ``L = 4`` and ``L = 200``, each
       ending as the model predicts), ``progress_table_wait`` (the boundary
       window waits for record 1 and eight late override entries with
       ``WDOG_PROGRESS`` at 64)
   * - Watchdog minimums
     - ``wdog_minimum_writes`` (writes of 0, 1, half the minimum and one below
       it refused on APB and on the TAP and leaving the register as it was,
       the minimum, one above it and 0xFFFF accepted, a refused write taking
       no ownership, and the TAP's ``ERROR`` and zero ``RDATA`` for a refused
       ``WDOG_PROGRESS`` of 63)
   * - Reset handoff
     - ``rh_ack_never``, ``rh_ack_stuck``
   * - Safe state forced by the self-check
     - ``safe_state_status`` (see `Safe state after a stuck sequencer`_)
   * - Run lock from a sequencer fault to ``rst_n``
     - ``run_lock_window_apb`` (the sequencer's state held at idle in a run
       that APB owns, and a ``MODE`` write, a ``TP_ENABLE`` write, ``START``,
       ``RELEASE``, ``ABORT``, ``LOG_CLEAR`` and ``START`` again first between
       the run's end in the guard's view and the self-check's decision, then
       in the safe state, then after ``rst_n``, each answer, ``STATUS``,
       the configuration and the log as the register model gives them),
       ``run_lock_window_tap`` (the ``MODE`` write, the ``TP_ENABLE`` write,
       ``START`` and ``LOG_CLEAR`` over the TAP, which owns the block, one
       request in each run between the run's end and the decision, and the
       whole list in the safe state in the first run),
       ``run_lock_from_start`` (``TP_ENABLE`` writes back to back from
       ``START``, with the sequencer's state held at idle from before it,
       until the safe state has held for 64 cycles, each write starting on
       every edge from 2 to 63 after ``START`` across two runs, and every
       write refused)
   * - Stuck-at faults of the guard's log, its error rails and its
       ``RESULT`` output to the register file
     - Each site is held through VPI, and no read of ``RESULT`` and no
       cycle of the guard's ``RESULT`` output (where it is not the held
       site) may show pass, intermittent or complete, before a run, after
       ``LOG_CLEAR``, in a run or after it, until the site is released.
       ``run_record_logged_stuck``
       (the log's logged flag held at 1 from power-up, then ``LOG_CLEAR``
       and a partition fault run, a log holding a result blocking
       ``START``), ``run_record_logged_in_run`` (the same flag held at 1
       from the edge after ``START``, a run that must end with the handoff
       complete and ``RESULT`` other than none),
       ``run_record_rail_b_error`` (rail B's error flop and its whole cause
       register each held at 0 and at 1 from power-up),
       ``run_record_rail_b_cause_bits`` (each of the 32 rail B cause bits
       held at 0 and at 1, 64 cases). A held rail B flop may make the two
       error outputs equal, which the specification names the sign of a
       broken block, so these two tests count the cycles of an equal pair
       instead of failing on them, and every other test fails on the first
       one. ``run_record_ending_reset_pin`` (the log's ending flop held at 0
       through two passing runs, as a reset pin stuck in reset would hold
       it: ``RESULT`` must leave running within 34 cycles of both units
       going idle and read BIST fault with cause 21, kept until ``rst_n``),
       ``run_record_ending_high_power_up`` and
       ``run_record_ending_high_mid_run`` (the same flop held at 1 from
       power-up, and from the second window of a partition fault run, which
       must end in the exit with the handoff complete),
       ``run_record_result_field`` (each bit of the guard's ``RESULT``
       output held at 0 and at 1 from ``START`` through a partition fault
       run, with ``DROOP`` writes and ``START`` tried and refused all through
       the run, ``CAUSE`` and the error as the model predicts),
       ``run_record_none_with_error`` (bit 0 of that output held at 0
       through a partition fault run, so the fail reads none with the error
       set, 0x10: ``STATUS.START_BLOCKED`` must read 1 and ``START`` must be
       refused, as the register model predicts, until ``LOG_CLEAR``),
       ``run_record_tp_change_held`` (the sequencer's ``tp_en`` flop
       written through VPI in mid-interval, a
       BIST fault with cause 19 that ``LOG_CLEAR`` logs again, with the
       error pair held and ``START`` refused until ``rst_n``),
       ``run_record_form_a_set``, ``run_record_form_a_clear``,
       ``run_record_form_b_set`` and ``run_record_form_b_clear`` (each form
       of the run-ended record held alone, set from power-up, which is
       logged as cause 21 with no run and no handoff, or clear through a
       passing run, which ends with cause 21, kept until ``rst_n``),
       ``run_record_running_idle`` (the log's running flag held at 1 from
       power-up, cause 21 within the idle bound with no quiesce or handoff,
       kept until ``rst_n``). ``run_record_tp_change_held``,
       ``run_record_ending_reset_pin``, ``run_record_form_*`` and
       ``run_record_running_idle`` then assert ``rst_n``, with any held
       site released, and finish with a run that must pass.
   * - Resets of one domain, and an access in the first cycle after
     - ``reset_rst_n``, ``reset_rst_n_start``, ``reset_rst_n_random_*``,
       ``reset_apb_meets_rst_n`` (an APB read and write whose access phase
       meets ``rst_n`` wait and complete), ``reset_rst_n_otp`` (``rst_n``
       with an OTP read outstanding), ``reset_rst_b_n``,
       ``reset_rst_b_n_idle``, ``reset_rst_b_n_held``, ``reset_trst_n``,
       ``reset_apb_traffic`` (APB without wait states under ``trst_n`` and
       ``rst_b_n`` and in the first cycle after each),
       ``reset_apb_other_domains`` (an APB write whose access phase meets
       ``trst_n`` or ``rst_b_n`` and a read set up in the first cycle after
       each release, served without wait states, with only ``rst_b_n``
       logging cause 17), ``reset_rst_n_inputs``
       (``rst_n`` held in mid-run while the Q-channel, ``rh_ack``, droop,
       tester and OTP inputs move: safe outputs at every edge, nothing taken,
       a fresh run passes), ``mfg_reset_rst_n``, ``mfg_reset_rst_b_n`` and
       ``mfg_reset_trst_n`` (each reset alone in a manufacturing run).
       ``reset_rst_n_inputs`` and ``mfg_reset_rst_n`` require ``chain_si``,
       which has no reset, to keep its value while ``rst_n`` is low.
       ``reset_phase_apb_read`` (an ``ID`` read),
       ``reset_phase_apb_write`` (a ``DROOP`` write read back) and
       ``reset_phase_apb_write_run`` (a ``RUN`` write read back, with the
       block still idle) let ``rst_n``
       rise in the high half of a cycle, in the low half, or just before the
       next edge, with the transfer's setup phase ending at the first to
       fourth edge after the rise. A transfer set up by the second edge is
       served at the third, with ``apb_pready`` low until then, and completes
       at the fourth, and the next transfer has no wait state.
       ``reset_phase_apb_mid_transfer`` asserts ``rst_n`` for one or four
       cycles from the setup or the access phase of a read or write, and the
       held transfer is served at the third edge after the rise against the
       registers as the reset left them. Every case runs on its own harness
       from power-on.
   * - Log, error pair and status during and after a run
     - ``error_first_fail`` (the error pair set as soon as interval 0 is
       classed a fail, ``RESULT`` at running while the run goes on),
       ``sig_each_interval`` (``SIG_HI:SIG_LO`` shows every interval's
       signature in turn), ``log_sticky`` (the log and FIFO kept through
       ``RELEASE``, ownership, a refused ``START``, ``trst_n`` and idle
       inputs, emptied by ``LOG_CLEAR`` but for ``OTP_STATUS``),
       ``status_during_run``
   * - Registers and ownership
     - ``registers`` (``VERSION`` 1.5 among the reset values),
       ``registers_mfg`` (reset values and read-back of the
       ``MFG_*`` registers, ``MFG_OVR_COUNT`` above 8 and the holes at
       ``0x18C + 16e`` refused, run lock, reset on a new owner),
       ``apb_refusal`` and ``tap_refusal`` (0x034 as the unmapped address,
       since 0x030 is ``TP_ENABLE``), ``log_clear_end_race``,
       ``tap_same_cycle_start``, ``tap_ownership_random_*``
       (APB and TAP requests interleaved at random against the ownership and
       run-lock rules); same-cycle APB and TAP requests also in unit test
       ``access``
   * - Manufacturing mode, compressed patterns
     - ``mfg_compressed_l200`` (64 patterns at ``L = 200``) and
       ``mfg_compressed_short`` (80 patterns at ``L = 8``), each with X
       sources masked by ``MFG_MASK`` and cubes from random care bits and
       stuck-at faults, every care bit checked in the partition model after
       its window's last shift; ``mfg_complete`` (result complete, error
       clear, no OTP read)
   * - Manufacturing mode, faults and X
     - ``mfg_fault`` (a stuck-at fault differs from the fault-free outputs
       in exactly the slots the model predicts, the targeted one included),
       ``mfg_x_unmasked`` (an unmasked X predicted and skipped),
       ``mfg_override`` (``MFG_OVR`` entries cover an X in one pattern, the
       higher-numbered of two entries winning)
   * - Manufacturing mode, stops and timing
     - ``mfg_droop``, ``mfg_droop_sync``, ``mfg_droop_warmup`` (a droop
       warning in a shift, sync or warm-up slot aborts with cause 3 through
       the normal exit), ``mfg_abort_sync``, ``mfg_abort_warmup``,
       ``mfg_abort_shift``, ``mfg_abort_launch_capture`` (each reaching
       ``rh_req`` within 256 cycles), ``mfg_capture_sweep`` (every legal
       capture setting keeps ``tester_so`` on the tester's grid)
   * - TAP instructions and the controller
     - ``tap_idcode_bypass`` (IDCODE after ``trst_n`` and after five TMS-high
       edges, BYPASS for every other code, Capture-IR, the 45-bit
       ``REG_ACCESS`` length)
   * - TAP accesses, run from the TAP alone
     - ``tap_tck_40mhz`` (four ``tck`` phases at 40 MHz and one walking rate
       just below), ``tap_tck_slow`` (about 2.1 MHz), ``tap_mfg_run``
       (manufacturing run), each checked against the model
   * - TAP under resets and a stopped ``tck``
     - ``tap_trst_mid_access``, ``tap_rst_n_mid_access``, ``tap_rst_n_held``
       (a ``START`` held through ``rst_n`` with ``tck`` stopped is never run
       after the release and answers ``RDATA`` 0. One that the ``clk`` side
       had not served before the reset answers with ``ERROR``, and one that it
       had served may answer either way, as the specification allows),
       ``tap_first_after_reset`` (the two rising edges that keep the TAP in
       Test-Logic-Reset after ``trst_n`` and an access right after them, and
       an access in the first ``clk`` cycle after ``rst_n`` and ``rst_b_n``),
       ``tap_tck_stop``, ``tap_trst_n_scans`` (whole scans clocked under
       ``trst_n`` reach nothing, at rest and in a run)
   * - OpenOCD
     - ``tap_openocd``: IR and DR scans, IDCODE from OpenOCD's own chain
       examination after Test-Logic-Reset and after ``trst_n``, BYPASS, and a
       BIST run configured, started and read back over ``REG_ACCESS``, with
       the signature checked against the model. The test fails when
       ``openocd`` is missing, and a run over 120 s of wall-clock time fails.
   * - Per-pattern X-mask overrides
     - An X source in a chain that only an override covers:
       ``xmask_ovr_first_last`` (first and last pattern of an interval),
       ``xmask_ovr_consecutive``, ``xmask_ovr_boundary`` (the last pattern
       unloaded in the next interval's first window under the previous
       interval's override), ``xmask_ovr_multi`` (eight entries on one
       pattern), ``xmask_ovr_late`` (override words 150 cycles late, the
       windows wait before their first shift and the signatures do not
       change), ``xmask_abort_override_wait`` (an ``ABORT`` while a window
       waits for its entries). A broken table is a bad record (cause 9):
       ``xmask_table_unsorted``, ``xmask_table_duplicate``,
       ``xmask_table_beyond_last``, ``xmask_table_stray``
   * - Low-toggle shift
     - ``low_toggle`` (shares 0 to 7, one per interval): every shift of
       every load window equals the ring and phase shifter with the held
       groups frozen at shift 0, and exactly the specification's selection of
       groups stays constant
   * - Diagnostics
     - ``diag_stuck`` (FIFO entries of one stuck-at fault name its group),
       ``diag_two_faults`` (two groups, with low-toggle shift and overrides),
       ``diag_transition``, ``diag_overflow`` (drop count),
       ``diag_fifo_live`` (``FIFO_HEAD`` and ``FIFO_POP`` read while the run
       goes on), ``diag_no_table``, ``diag_table_uncorrectable`` (cause 8 in
       the re-run), ``diag_abort_rerun``, ``diag_abort_rerun_l1`` (an
       ``ABORT`` swept cycle by cycle over the end of re-runs at L = 1,
       against ``DIAG_RUN`` and ``DIAG_CLEAN``), ``diag_rerun_p1`` (re-runs of
       one-pattern intervals at L = 1 to 16), ``diag_droop``, ``diag_clean``,
       ``diag_stop_on_fail``, ``diag_result_same`` (the result registers
       with and without ``DIAG_EN``), ``diag_cost`` (cycles of one re-run at
       L = 200 and P = 16), ``diag_table_late`` (table words 150 cycles late,
       the re-run windows wait before their first shift)
   * - Self-check injection in the running block
     - A non-one-hot state in ``uvl_seq``, ``uvl_occ``, ``uvl_isol`` and
       ``uvl_store`` (``inject_onehot_*``, and ``inject_onehot_sweep``,
       which flips every bit of the four state registers in turn), a PRPG
       ring bit (``inject_prpg_ring``), a MISR bit (``inject_misr_bit``), a
       bit of the configuration copy (``inject_config_copy``), a stuck chunk
       flop in each compare tree (``inject_compare_tree_a``,
       ``inject_compare_tree_b``). Each must end as a BIST fault with the
       error set and ``rh_req`` within 256 cycles of the fault.
       ``inject_count_shifts`` flips a bit of the guard's own shift count,
       which must end as a BIST fault with the count mismatch cause.
       ``parity_compact_*`` flip one bit of each register of the compactor
       pipeline, or hold a stage 0 bit between samples, in a BIST and a
       manufacturing run, and ``parity_misr_snapshot_tag`` flips a bit of the
       MISR's snapshot tag. Each must end as a BIST fault with cause 13 and
       ``rh_req`` within 256 cycles. ``guard_pipeline_toggle`` holds a bit of
       the sequencer's low-toggle selection (cause 15, ``rh_req`` within 256
       cycles) and ``guard_pipeline_capture`` a bit of its committed capture
       setting (cause 14 at the next window's first shift). The legal corners
       of these checks (``check_*``) and what follows a detection
       (``probe_*``) are described with the self-fault campaign.
       ``inject_names`` fails by name when a register of the table has moved
   * - Compactor and MISR parity checks (cause 13)
     - ``parity_compact_chain``, ``parity_compact_tag``,
       ``parity_compact_word``, ``parity_compact_tag_s1``,
       ``parity_compact_tester``, ``parity_compact_delay`` and
       ``parity_compact_tester_so``, each in a BIST run and in a
       manufacturing run (suffix ``_mfg``, or ``_bist`` for the
       ``tester_so`` register), and ``parity_misr_snapshot_tag``. Each upsets
       one bit of its register in the second window, and must end as a BIST
       fault with cause 13 and ``rh_req`` within 256 cycles of the upset.
       ``probe_sticky_parity``, ``probe_sticky_parity_mfg``,
       ``probe_sticky_tap_start``, ``probe_parity_idle`` and
       ``probe_parity_late`` check what the cause leaves behind (see `Check
       faults after the detection`_)
   * - Low-toggle selection check (cause 15)
     - ``guard_pipeline_toggle`` holds a selection bit of the sequencer at 1
       on a group that the pattern does not hold, and must end as a BIST
       fault with cause 15 and ``rh_req`` within 256 cycles.
       ``probe_sticky_toggle``, ``probe_toggle_later_pattern`` (a held group
       dropped), ``probe_toggle_retry``, ``probe_toggle_diag`` and
       ``probe_toggle_no_hold`` (a group held in the flush window and in a
       manufacturing run) must also end as a BIST fault with cause 15
   * - Capture-train check (cause 14)
     - ``guard_pipeline_capture`` holds the sequencer's committed setting at
       one B pulse too many, and must end as a BIST fault with cause 14 at
       the next window's first shift. ``probe_capture_interval`` does the
       same for the A count, the B count, the order and the stagger of one
       interval. ``probe_sticky_train``, ``probe_sticky_train_mfg``,
       ``probe_capture_droop``, ``probe_capture_record_wait``,
       ``probe_capture_stop_retry`` and ``probe_capture_mode_change`` place
       the wrong train before a droop pause, a record wait, a stop or a
       retry, and a change of mode
   * - Legal runs under the checks of causes 13, 14 and 15
     - ``check_*`` (see `Legal runs under the self-checks`_): no BIST fault
       and none of the three causes in every capture setting, share, retry,
       re-run, abort and droop pause that they drive
   * - Constrained random
     - ``stress_random_*`` (random legal configuration, capture settings, X
       map and masks, intermittent faults, OTP latency and single-bit errors,
       Q-channel and reset latencies, droop pulses), ``stress_abort_*`` (the
       same with an abort or a droop over the limit at a random cycle)
   * - Test points
     - Every run but ``tp_word_double_bit`` is checked against the model's
       results and compares the word at every capture pulse with the
       model's, with ``tp_mode`` high and steady over the train. All but the
       two word-error tests also check every change of ``tp_en``: one edge
       before the first shift of the window that brings a new word, and 0
       after the last shift and by the rise of ``rh_req``.
       ``tp_control_fault`` (a stuck-at 0
       behind a 12-input AND fails the interval whose word enables the control
       point, and passes with every word zero), ``tp_observe_fault`` (a
       stuck-at 1 on a net that reaches no flop fails only with its observe
       group on, not with every other group on), ``tp_words_per_interval``
       (a different word in each interval, each signature following its word,
       ``TP_ENABLE`` at 0xFFFF ignored in BIST mode), ``tp_retry`` (an
       intermittent fault behind the control point passes on the retry that
       applies the interval's word again), ``tp_diag_rerun`` (the re-run of the
       failing interval applies its word, with diagnostic tables that depend
       on it), ``tp_mfg`` (a manufacturing run with ``TP_ENABLE`` on two
       groups, every tester slot checked, ``TP_APPLIED`` and the run lock in
       mid-run), ``tp_applied`` (``TP_APPLIED`` and the port in the entry, in
       each interval and in the flush window, which keeps the last word),
       ``tp_word_single_bit`` (a corrected data bit and a corrected check bit
       of word 11), ``tp_word_double_bit`` (an uncorrectable word 11 ends as a
       BIST fault within 256 cycles, and no capture runs with the bad word),
       ``tp_zero_words`` (points declared and every word zero give the
       signatures of the partition without points), ``tp_random`` and
       ``tp_random_s*`` (random sizes, points and words on four seeds, every
       group off in at least one interval)
   * - Test points under stops, faults and resets
     - ``tp_abort_launch_capture`` (an ``ABORT`` between the launch and
       capture pulses keeps the word until the train has stopped and clears it
       one or two edges after its last pulse, before ``rh_req``),
       ``tp_otp_double_bit`` (an uncorrectable word 11 in the prefetch of
       record 2 while an earlier word is applied), ``tp_droop_reseed`` (a droop
       pause over the reseed into interval 1, the new word one edge before the
       first shift after the resume), ``tp_retry_order`` and
       ``tp_rerun_order`` (the words in the order of the retries and re-runs,
       the boundary window's word before each replay), ``tp_rst_n_mid_run``
       (``rst_n`` in mid-shift and in a capture train clears both outputs at
       once, and the next run applies its words), ``tp_qdeny`` (a cancelled
       quiesce shows no word and no ``tp_mode``), ``tp_rh_ack_never`` (with no
       ``rh_ack`` the exit holds ``rh_req`` with ``tp_en`` zero and the clocks
       under test control without a pulse, so ``tp_mode`` stays high and no
       point is enabled), ``tp_stuck_bit`` (one bit of the sequencer's
       ``tp_en`` flop held at 1 or at 0 against the word, a BIST fault with
       cause 19 and ``rh_req`` within 256 cycles), ``tp_stuck_all_ones``
       (every bit held at 1 while idle, at ``START`` and from the first
       shift: cause 19, ``START`` refused or the quiesce cancelled or the
       exit taken, and ``tp_mode`` low through the exit and 1000 functional
       cycles), ``tp_seq_upset`` (each bit of the sequencer's state register
       flipped in a window with a nonzero word, ending in a BIST fault or the
       safe state with every monitor rule kept), ``tp_mode_stuck`` (the clock
       controller's ``tp_mode`` flop held at 0 in mid-run, a BIST fault with
       cause 19 and ``rh_req`` within 256 cycles, and held at 1 while idle,
       cause 19 logged with no handoff, ``START`` refused and ``LOG_CLEAR``
       emptying the log), ``tp_enable_access``
       (``TP_ENABLE`` from the owner while idle, refused from the other side
       and in a run, cleared when the other side takes ownership, and held
       through a manufacturing run from the TAP), ``tp_bist_ignores_register``
       (a BIST run applies the record words with ``TP_ENABLE`` at 0xFFFF)
   * - Top-up intervals
     - Every run is checked against the model's results, every care bit of
       every encoded cube at the chain loads, ``STREAM_STATUS`` after the
       run, and that word 12 and every stream word were read.
       ``topup_mixed`` (a top-up interval between pseudo-random ones),
       ``topup_c1``, ``topup_c2``, ``topup_c4``, ``topup_c8`` (each ``C``
       at ``L = 16``), ``topup_d1`` and ``topup_dp`` (``D = 1`` and
       ``D = P``), ``topup_short_shift`` (``L = 3``), ``topup_c1_partial``
       (30 bits in one partial word), ``topup_partition_fault`` (a stuck-at
       fault that only the top-up pattern detects fails the interval, and
       the same image passes without it), ``topup_version1`` (a version
       0x01 image never reads word 12), ``topup_mfg_unchanged`` (a top-up
       image in manufacturing mode reads nothing, the tester outputs as the
       model gives them)
   * - Top-up waits, rates, retries and stops
     - ``topup_otp_slow`` (an OTP answering every 90 cycles with overrides
       and a diagnostic re-run, a stream of twice the buffer, slots that
       wait), ``topup_slow_droop_limit`` (an OTP answering every 120 cycles
       with ``DROOP.LIMIT`` at 1 passes), ``topup_rate_c1`` to
       ``topup_rate_c8`` (the OTP at exactly the rate the specification
       states for ``C``, 16 override words per pattern and a diagnostic
       re-run at ``L = 200``, windows 2 to ``P-1`` of the first attempt
       without a wait and at the shortest capture distance),
       ``topup_retry_intermittent`` (a mismatch in the first attempt of a
       top-up interval passes on the retry, which reads the stream again),
       ``topup_retry_before`` (a retry of the pseudo-random interval before
       a top-up one), ``topup_rerun_prefetched`` (a re-run of a failing
       top-up interval whose successor's stream is already in the buffer),
       ``topup_stop_prefetched`` (``STOP_ON_FAIL`` after a failing interval
       whose successor's stream is in the buffer, then a passing run),
       ``topup_abort_stream``, ``topup_droop_stream``,
       ``topup_rst_n_stream`` (an ``ABORT``, a droop pause or ``rst_n`` in
       the middle of a stream, then a passing run), ``topup_droop_reseed``
       (a droop pause over the reseed of a top-up interval),
       ``topup_stream_status`` (``STREAM_STATUS`` sampled in every
       deterministic window, after the run and after ``START``)
   * - Top-up errors
     - A bad word 12 ends the run as a BIST fault with cause 9 before the
       interval starts: ``topup_err_d_above_p``, ``topup_err_d0_bits``,
       ``topup_err_channels`` (every ``C`` other than 1, 2, 4 and 8),
       ``topup_err_stream_wrap``, ``topup_err_len_zero``,
       ``topup_err_low_toggle``, ``topup_err_reserved``,
       ``topup_err_len_short``, ``topup_err_len_long``,
       ``topup_err_leftover`` (a set left-over bit of the last word), and
       ``topup_stream_at_top`` (a stream that ends at 0x1_0000 passes).
       Stream reads: ``topup_stream_single_bit`` (corrected and counted, a
       corrected left-over bit included), ``topup_err_stream_double_bit``
       (two flipped bits and an OTP read error, cause 8),
       ``topup_err_stream_timeout`` (a stream read never answered while a
       slot waits, cause 5 with ``WDOG_PROGRESS`` below ``WDOG_OTP``).
       Held sites end as a BIST fault with the handoff complete, never as a
       pass or fail: ``topup_err_d_stuck_seq`` and
       ``topup_err_d_stuck_store`` (``D`` raised and lowered in the
       sequencer's copy and in the store's staged record, cause 7 or 23 and
       ``rh_req`` within 256 cycles of the latest detection that the
       specification allows), ``topup_err_buffer_stuck`` (data and parity
       bits of the buffer entries, cause 22 or 23, and a left-over bit that
       is never injected, which may also pass with the model's signatures),
       ``topup_err_inject_stuck`` (channels of the injection register and
       its valid flop, cause 22 or 23, and an unused channel at ``C = 1``,
       which may end as a BIST fault of any cause or match the model).
       Flushes: ``topup_abort_flush`` and ``topup_rst_n_flush`` (an
       ``ABORT`` or ``rst_n`` in the middle of a word, with a stream read
       outstanding and after the next stream was read ahead, then a passing
       run from the same image)

The same-cycle case cannot be aimed from the TAP directly, because a TAP
request reaches the register file through the ``tck`` to ``clk`` handshake.
``tap_same_cycle_start`` therefore finds, for each of the eight ``clk``
phases of a 40 MHz ``tck`` (the test fails unless the scans reach Exit1-DR
in eight distinct phases), the edge at which a TAP request alone is served,
in three ways that must agree: the fall of ``q_reqn`` after a TAP ``START``,
with the delay measured for an APB ``START``, and APB reads of ``RESULT``
placed around a TAP ``START`` and a TAP ``LOG_CLEAR``. A read sees a request
from the edge after it was served, because ``apb_prdata`` is a flop loaded at
the setup edge. Because the update starts on the falling ``tck`` edge in
Update-DR, the request is served before the scan's last ``tck`` cycle, so
``q_reqn`` and the error pair are watched after every ``clk`` edge from the
start of the scan, and the scan runs on with ``tck`` stopped in
Run-Test/Idle until 48 edges after Exit1-DR so that every read and APB
``START`` can be placed. The contest runs repeat the same scan with an APB
``START`` placed from two edges before to two edges after that edge. APB
must win from the same edge on, and the TAP must win when APB comes later.
The 40 contests run even when the three measures disagree, and a contest
that could not run is a failure. The error pair is not used as a reference:
it clears one edge later after a TAP ``LOG_CLEAR`` than after an APB one,
which the specification leaves open.

Cover points
------------

A cover point is recorded by a cover property in one of the bound cover
checkers (``rtl/check/uvl_cover_*.sv``), named below as module and label, or,
where the column says none, only by the checks of its test. ``make coverage``
fails on any cover property that no test of ``make test`` hits, and lists the
tests that hit each property in ``build/coverage/covers.txt``.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Cover property
     - Test
   * - Abort between the launch and capture pulses
     - ``uvl_cover_occ.c_stop_between_pulses``
     - ``abort_launch_capture``, ``mfg_abort_launch_capture``, unit tests
       ``occ`` and ``seq``
   * - X source in a chain whose mask belongs to the previous interval
     - ``uvl_cover_xmask.c_mask_change`` (a new interval mask reaches the
       shadow while the old one is in use)
     - ``multi_interval_xmask``
   * - Reseed that coincides with a droop pause
     - ``uvl_cover_seq.c_droop_reseed`` (the pause holds the slot boundary
       that would reseed)
     - ``droop_reseed``, ``droop_entry``, ``droop_retry``,
       ``stress_random_*`` (four seeds), unit test ``seq``
   * - APB and TAP requesting a run in the same cycle
     - ``uvl_cover_access.c_same_cycle_start``
     - ``tap_same_cycle_start``, unit test ``access``
   * - Mismatch that passes on retry, reported as intermittent
     - ``uvl_cover_guard.c_retry_pass``, ``uvl_cover_guard.c_result_intermittent``
     - ``retry_intermittent``
   * - Retry that fails again
     - ``uvl_cover_guard.c_retry_fail``
     - ``retry_fail``
   * - Every capture setting corner: 1 and 4 pulses in each domain, either
       order, stagger 0 and 6
     - ``uvl_cover_occ.c_capture_aA_bB_O_first_sS`` for A and B in 1 and 4,
       O in a and b, S in 0 and 6 (16 properties)
     - ``capture_sweep``, ``mfg_capture_sweep``, unit tests ``seq`` and
       ``occ``
   * - Worst capture window (one A pulse, stagger 6, four B pulses)
     - ``uvl_cover_occ.c_capture_a1_b4_a_first_s6``
     - ``capture_sweep``, unit tests ``seq`` and ``occ``
   * - Shortest and longest capture window in manufacturing mode, where the
       capture distance is a multiple of 4
     - ``uvl_cover_seq.c_mfg_capture_shortest``,
       ``uvl_cover_seq.c_mfg_capture_longest``
     - ``mfg_capture_sweep``, unit test ``seq``
   * - Abort in every sequencer state of a run
     - ``uvl_cover_seq.c_abort_entry``, ``c_abort_settle``,
       ``c_abort_record``, ``c_abort_shift``, ``c_abort_capture``,
       ``c_abort_drain``, ``c_abort_halt``, ``c_abort_exit``,
       ``c_abort_cancel``
     - ``abort_quiesce``, ``abort_entry_sweep`` (settle),
       ``abort_record_wait``, ``abort_shift``, ``abort_capture``,
       ``abort_retry_gap`` (drain), ``abort_bist_fault`` (halt),
       ``abort_exit``, ``abort_cancel``
   * - Abort in a sync slot, in the warm-up and in a shift slot in
       manufacturing mode
     - ``uvl_cover_seq.c_abort_mfg_sync``, ``c_abort_mfg_warmup``,
       ``c_abort_mfg_shift``
     - ``mfg_abort_sync``, ``mfg_abort_warmup``, ``mfg_abort_shift``
   * - Droop pause in every window state
     - ``uvl_cover_seq.c_droop_settle``, ``c_droop_record``,
       ``c_droop_shift``, ``c_droop_capture``, ``c_droop_drain``
     - ``droop_entry`` (settle), ``droop_retry`` (record), ``droop_shift``,
       ``droop_launch_capture``, ``droop_random_s33`` (drain), unit test
       ``seq``
   * - Droop warning in a sync slot, in the warm-up and in a shift slot in
       manufacturing mode
     - ``uvl_cover_seq.c_droop_mfg_sync``, ``c_droop_mfg_warmup``,
       ``c_droop_mfg_shift``
     - ``mfg_droop_sync``, ``mfg_droop_warmup``, ``mfg_droop``, unit test
       ``seq``
   * - Every run result: pass, intermittent, fail, BIST fault, aborted and
       complete
     - ``uvl_cover_guard.c_result_pass``, ``c_result_intermittent``,
       ``c_result_fail``, ``c_result_bist_fault``, ``c_result_aborted``,
       ``c_result_complete``
     - ``bist_l200``, ``retry_intermittent``, ``partition_fault``,
       ``inject_*``, ``abort_capture``, ``mfg_complete``
   * - Interval classes as they are written, and a retry order
     - ``uvl_cover_guard.c_class_pass``, ``c_class_bist_fault``,
       ``c_fail_no_retry``, ``c_retry_order``
     - ``bist_l200``, ``inject_compare_tree_*``, ``partition_fault``,
       ``retry_fail``
   * - Every cause bit of the sticky log
     - ``uvl_cover_guard.c_cause_*``, one per cause from 0 to 21 (22
       properties, ``c_cause_test_point`` for cause 19,
       ``c_cause_run_status`` for cause 20 and ``c_cause_run_record`` for
       cause 21). The three ``tp_en``
       detections of cause 19 are also covered by
       ``uvl_cover_health.c_tp_port_mismatch``, ``c_tp_outside_windows`` and
       ``c_tp_change_bad``, its ``tp_mode`` check by
       ``c_tp_mode_low_in_test`` and ``c_tp_mode_high_outside_test``, and
       cause 20 by ``c_run_status_idle`` and ``c_run_status_run`` (below)
     - the abort, Q-channel, droop, OTP, reset, watchdog and injection
       tests (``inject_count_shifts``, ``record_index`` and
       ``progress_timeout`` for the count, record index and progress
       causes), unit test ``guard``
   * - Record not staged, window waiting for OTP
     - ``uvl_cover_seq.c_wait_record``
     - ``otp_slow``
   * - Stuck interval index repeating records 0 to 7
     - ``uvl_cover_count.c_index_repeat``
     - unit test ``guard``
   * - BIST fault with no run active
     - ``uvl_cover_guard.c_fault_outside_run``
     - ``reset_rst_b_n_idle``, unit test ``guard``
   * - ``LOG_CLEAR`` while a check still holds its cause
     - ``uvl_cover_guard.c_clear_with_held_cause``
     - ``probe_sticky_parity``, ``probe_sticky_parity_mfg``,
       ``probe_sticky_train_mfg``, ``probe_sticky_toggle``,
       ``probe_sticky_tap_start``, ``probe_parity_idle``
   * - Safe state forced after an accepted ``START``
     - ``uvl_cover_guard.c_safe_hold``
     - unit test ``guard`` (backstop cases)
   * - TAP request held through ``rst_n``
     - ``uvl_cover_handshake.c_request_through_reset``
     - ``tap_rst_n_held``, unit tests ``tap`` and ``wrap``
   * - APB and TAP each taking ownership and starting a run
     - ``uvl_cover_access.c_claim_apb``, ``c_claim_tap``, ``c_start_apb``,
       ``c_start_tap``
     - nearly every top-level test for APB, ``tap_mfg_run``,
       ``tap_openocd`` and the other TAP tests, unit tests ``access`` and
       ``tap``
   * - Override at the first and at the last pattern of an interval
     - ``uvl_cover_xmask.c_override_first``, ``c_override_last``
     - ``xmask_ovr_first_last``
   * - X source on the last pattern of an interval, covered only by that
       interval's override
     - ``uvl_cover_xmask.c_override_boundary``
     - ``xmask_ovr_boundary``
   * - Override entries late, window waiting before its first shift
     - ``uvl_cover_seq.c_wait_override``
     - ``xmask_ovr_late``
   * - Eight override entries on one pattern
     - ``uvl_cover_xmask.c_override_eight_groups``
     - ``xmask_ovr_multi``
   * - Manufacturing-mode override from the registers
     - ``uvl_cover_xmask.c_mfg_override``
     - ``mfg_override``
   * - Every low-toggle share from 0 to 7
     - ``uvl_cover_seq.c_toggle_share_0`` to ``c_toggle_share_7``
     - ``low_toggle``
   * - Parity error of each compactor stage (stage 0 data and tag, stage 1
       word and tag, tester level, delay line, ``tester_so`` register) in
       each mode
     - ``uvl_cover_compact.c_chain_error_s0_bist`` to
       ``c_tester_so_error_bist``, and ``c_chain_error_s0_mfg`` to
       ``c_tester_so_error_mfg``
     - ``parity_compact_*`` (one test per stage and mode), unit test
       ``compact``
   * - Compactor check error taken into the MISR's parity error in each mode,
       and a snapshot tag parity error
     - ``uvl_cover_misr.c_check_error_bist``, ``c_check_error_mfg``,
       ``c_snapshot_tag_error``
     - ``parity_compact_*``, ``parity_misr_snapshot_tag``, unit test ``misr``
   * - Low-toggle selection compared on a held step, and a difference found
     - ``uvl_cover_count.c_toggle_held_step``, ``c_toggle_error``
     - ``low_toggle``, ``guard_pipeline_toggle``, unit test ``guard``
   * - Capture train checked in each mode, and a difference found
     - ``uvl_cover_count.c_train_checked_bist``, ``c_train_checked_mfg``,
       ``c_train_error``
     - every BIST and manufacturing run with a capture,
       ``guard_pipeline_capture``, unit test ``guard``
   * - Low-toggle selection differing by an extra held group, and by a
       missing one
     - ``uvl_cover_stimulus.c_toggle_extra_group``,
       ``c_toggle_missing_group``
     - unit test ``guard``
   * - Each compare of the capture-train check failing alone (A count, B
       count, the gap under an A-first and a B-first setting), and an
       A-first train whose B pulse is one edge past the stagger, which passes
     - ``uvl_cover_stimulus.c_train_wrong_pulses_a``,
       ``c_train_wrong_pulses_b``, ``c_train_wrong_gap_a_first``,
       ``c_train_wrong_gap_b_first``, ``c_train_b_late_passed``
     - unit test ``guard`` (the A-first gap in its own wide-stagger run)
   * - Fail FIFO full, pushes dropped and counted
     - ``uvl_cover_diag.c_fifo_drop``
     - ``diag_overflow``, unit test ``diag``
   * - Full fail FIFO pushed and popped in one cycle
     - ``uvl_cover_diag.c_fifo_full_push_pop``
     - unit test ``diag``
   * - FIFO popped while the run is active
     - ``uvl_cover_access.c_pop_live``
     - ``diag_fifo_live``
   * - Re-run that finds every pattern matching, and one that does not
     - ``uvl_cover_diag.c_rerun_clean``, ``c_rerun_failing``
     - ``diag_clean``, ``diag_stuck``
   * - Abort, droop pause and uncorrectable table word during a re-run
     - ``uvl_cover_guard.c_rerun_abort``, ``c_rerun_droop``,
       ``c_rerun_uncorrectable``
     - ``diag_abort_rerun``, ``diag_droop``, ``diag_table_uncorrectable``
   * - BIST fault from an upset flop in each checked unit
     - ``uvl_cover_health.c_upset_seq``, ``c_upset_occ``, ``c_upset_isol``,
       ``c_upset_store``, ``c_upset_prpg``, ``c_upset_misr``
     - ``inject_*``
   * - Every legal capture setting (1 to 4 pulses per domain, both orders,
       stagger 0 to 6) in both modes
     - ``uvl_cover_occ.c_capture_*`` (the 16 corners)
     - ``capture_sweep``, ``mfg_capture_sweep``
   * - ``ABORT`` during a quiesce cancel
     - ``uvl_cover_seq.c_abort_cancel``
     - ``abort_cancel``
   * - Abort in every phase of a BIST run: quiesce, clamp up before the first
       shift, record wait, override wait, shift, between launch and capture,
       capture train, flush window, retry, re-run, droop pause, exit
     - ``uvl_cover_seq.c_abort_*``, ``uvl_cover_occ.c_stop_between_pulses``,
       ``uvl_cover_guard.c_rerun_abort``
     - ``abort_quiesce``, ``abort_takeover``, ``abort_record_wait``,
       ``xmask_abort_override_wait``, ``abort_shift``, ``abort_launch_capture``, ``abort_capture``,
       ``abort_flush``, ``abort_retry_gap``, ``diag_abort_rerun``,
       ``abort_droop_pause``, ``abort_exit``
   * - Abort before, inside and after the last window of a re-run at L = 1
     - none
     - ``diag_abort_rerun_l1``
   * - Droop warning in a shift, at a reseed, in a capture train, between
       launch and capture, in the flush window, in a re-run, up from the
       entry into the first window, and ignored before and after the windows
     - ``uvl_cover_seq.c_droop_*``, ``uvl_cover_guard.c_rerun_droop``
     - ``droop_shift``, ``droop_reseed``, ``droop_capture``,
       ``droop_launch_capture``, ``droop_flush``, ``diag_droop``,
       ``droop_entry``, ``droop_outside_windows``
   * - Signature mismatch found during a droop pause
     - none
     - ``droop_retry``
   * - ``ABORT`` and a BIST fault in the same cycle
     - none
     - ``abort_bist_fault``
   * - Each side taking the block while it is unowned
     - ``uvl_cover_access.c_claim_apb``, ``c_claim_tap``
     - ``apb_refusal`` (APB), ``tap_refusal`` (TAP after an APB ``RELEASE``)
   * - APB access phase meeting ``rst_n``
     - none
     - ``reset_apb_meets_rst_n``
   * - Each result class and each cause bit
     - ``uvl_cover_guard.c_result_*``, ``c_cause_*``
     - see `Result classes and causes`_
   * - Every test-point group switched on in one interval and off in another
       of the same run
     - ``uvl_cover_seq.c_tp_group_0_on_off`` to ``c_tp_group_15_on_off``
     - unit test ``seq`` (random words per interval, interval 2 at zero),
       and at the top level ``tp_applied``, ``tp_retry_order`` and
       ``tp_rerun_order``, which switch all 16 groups between them, with more
       from ``tp_random*`` and the other tests with random words
   * - Nonzero test-point word committed again by a retry and by a
       diagnostic re-run
     - ``uvl_cover_seq.c_tp_retry_word``, ``c_tp_diag_word``
     - ``tp_retry`` and ``tp_retry_order`` (retry), ``tp_diag_rerun`` and
       ``tp_rerun_order`` (re-run), unit test ``seq``
   * - Exit ordered inside a capture train with a nonzero word
     - ``uvl_cover_seq.c_tp_abort_in_train``
     - ``tp_abort_launch_capture``, unit test ``seq`` (an abort at every cycle
       of a train)
   * - Droop pause holding the reseed into an interval whose word differs
     - ``uvl_cover_seq.c_tp_droop_reseed_change``
     - ``tp_droop_reseed``, unit test ``seq``
   * - Nonzero ``TP_ENABLE`` word committed in manufacturing mode
     - ``uvl_cover_seq.c_tp_mfg_word``, ``uvl_cover_health.c_tp_commit_mfg``
     - ``tp_mfg``, ``tp_enable_access``, unit test ``seq`` (the first) and
       ``guard`` (the second)
   * - Nonzero record word committed in BIST mode
     - ``uvl_cover_health.c_tp_commit_bist``
     - every ``tp_*`` BIST run, unit test ``guard``
   * - ``tp_mode`` rising after a takeover and falling at the handback
     - ``uvl_cover_occ.c_tp_mode_on``, ``c_tp_mode_off``
     - every top-level run test, unit tests ``occ`` and ``seq``
   * - ``tp_en`` differing from the guard's copy of the committed word
     - ``uvl_cover_health.c_tp_port_mismatch``
     - ``tp_stuck_bit``, ``tp_stuck_all_ones``, unit test ``guard``
   * - Nonzero ``tp_en`` outside the span from the first commit to the exit
     - ``uvl_cover_health.c_tp_outside_windows``
     - ``tp_stuck_bit``, ``tp_stuck_all_ones``, ``tp_seq_upset``, unit test
       ``guard``
   * - ``tp_en`` changing at each of its three allowed edges (commit, the
       exit's first step, the safe state's clear), at a retry's commit, and
       at an edge that is none of them
     - ``uvl_cover_health.c_tp_change_commit``, ``c_tp_change_exit``,
       ``c_tp_change_safe``, ``c_tp_change_bad``,
       ``uvl_cover_count.c_tp_retry_commit``
     - unit test ``guard`` (every one), and at the top level
       ``tp_change_clean``, ``tp_retry_order``, ``tp_commit_*``,
       ``tp_change_*``, ``spec_tp_first_early``, ``spec_tp_first_late``,
       ``spec_tp_retry_late``, ``spec_tp_rerun_late`` and
       ``spec_tp_safe_clear``
   * - The sequencer's run report differing from its state, with no run and
       in a run
     - ``uvl_cover_health.c_run_status_idle``, ``c_run_status_run``
     - ``status_report_stuck_high``, ``status_report_stuck_low``,
       ``safe_state_status``, the one-cycle and one-edge differences of
       ``spec_report_*`` (with no run, in a run, at the state's leaving and
       return, and the hold of cause 20 over a ``LOG_CLEAR``), unit test
       ``guard``
   * - A commit edge of the guard at which ``tp_en`` keeps a word other
       than the new one (a commit that the sequencer left out)
     - ``uvl_cover_health.c_tp_commit_missed``
     - ``gap_tp_commit_missed``, unit test ``guard`` (``tp_commit_lost`` and
       the late-commit cases)
   * - ``LOG_CLEAR`` kept from the log while the backstop counts, and in the
       safe state
     - ``uvl_cover_backstop.c_log_clear_armed``, ``c_log_clear_safe``
     - ``gap_log_clear_seq_idle``, ``gap_log_clear_idle_report``,
       ``safe_state_status`` (the safe state), unit test ``guard``
       (``log_clear_backstop``)
   * - Guard's copy of a nonzero word cleared at the exit and in the safe
       state
     - ``uvl_cover_health.c_tp_clear_exit``, ``c_tp_clear_safe``
     - the exit in every test-point run that ends with a nonzero word
       (``tp_applied``, for example), the safe state in unit test ``guard``
       only
   * - ``tp_mode`` low under test control, and high while the clocks run
       functionally
     - ``uvl_cover_health.c_tp_mode_low_in_test``,
       ``c_tp_mode_high_outside_test``
     - ``tp_mode_stuck`` (the clock controller's ``tp_mode`` flop held low
       in mid-run and high while idle), unit test ``guard`` (``tp_mode`` held
       low in a run, low for one capture cycle, high outside a run held and
       for one cycle)
   * - Watchdog write below its minimum refused from a side that may write
     - ``uvl_cover_access.c_wdog_below_minimum_refused``
     - ``wdog_minimum_writes``, unit test ``access``
   * - ``TP_ENABLE`` written, refused under the run lock, and refused from
       the side that does not own the block
     - ``uvl_cover_access.c_tp_write_accepted``, ``c_tp_refused_run_lock``,
       ``c_tp_refused_non_owner``
     - ``tp_enable_access`` (all three), ``tp_mfg`` (the first two), unit
       test ``access``
   * - Cause 21 logged, and a ``LOG_CLEAR`` while it is held
     - ``uvl_cover_guard.c_cause_run_record``, ``c_clear_with_run_record``
     - ``run_record_form_*``, ``run_record_running_idle``,
       ``run_record_ending_reset_pin``, ``run_record_ending_high_mid_run``
       (the first only), unit test ``guard``
   * - A class that would read pass, intermittent or complete without both
       forms of the run-ended record
     - ``uvl_cover_guard.c_good_class_without_record``
     - ``run_record_logged_stuck``, ``run_record_logged_in_run``,
       ``run_record_ending_high_power_up``, ``run_record_form_a_clear``,
       ``run_record_form_b_clear``
   * - A run that waits for every port to be back in run before its
       request, ending in the request and in the Q-channel timeout
     - ``uvl_cover_backstop.c_ready_wait_request``, ``c_ready_wait_timeout``
     - ``qdeny_ready_wait`` (the first), ``qch_ready_timeout`` (the
       second), unit test ``guard`` (``ready_wait``)
   * - A run that starts with an OTP read of the run before outstanding, and
       one that times out on it before a read of its own
     - ``uvl_cover_backstop.c_otp_wait_at_start``, ``c_otp_carried_timeout``
     - ``otp_carried_timeout``, unit test ``guard`` (``otp_carried``)
   * - The two forms of the run-ended record disagreeing, and the guard's
       second copy ordering the exit for them in a run
     - ``uvl_cover_backstop.c_record_split``, ``c_record_exit``
     - ``run_record_form_*``, ``run_record_ending_reset_pin`` and
       ``run_record_ending_high_mid_run`` (the first),
       ``run_record_ending_high_mid_run`` (the second)
   * - ``RESULT`` running while the sequencer and the isolation unit are
       both idle, in a cycle of a fault-free run and past the 32-cycle bound
     - ``uvl_cover_health.c_idle_running``, ``c_idle_running_error``
     - nearly every run test (the first), ``run_record_running_idle`` and
       ``run_record_ending_reset_pin`` (the second), unit test ``guard``
   * - The guard's run lock held after ``RESULT`` has left running, while
       the self-check counts and in the safe state
     - ``uvl_cover_guard.c_run_lock_counting``, ``c_run_lock_safe``
     - ``run_lock_*``, ``safe_state_status``, ``status_seq_fault_window``,
       ``gap_log_clear_seq_idle``, ``gap_log_clear_idle_report``,
       ``spec_fault_window``, ``spec_idle_in_flush``, ``spec_idle_in_hold``,
       ``run_record_ending_high_mid_run`` (the first only),
       ``spec_tp_safe_clear`` (the second only), unit test ``guard``
   * - A legal configuration write from a side that may own the block, and
       a ``LOG_CLEAR``, under the guard's run lock alone (the sequencer's
       report low and ``RESULT`` no longer running)
     - ``uvl_cover_access.c_config_refused_guard_lock``,
       ``c_log_clear_in_guard_lock``
     - ``run_lock_window_apb``, ``run_lock_window_tap``,
       ``safe_state_status``, ``run_lock_from_start`` (the first),
       ``gap_log_clear_seq_idle`` and ``gap_log_clear_idle_report`` (the
       second), unit tests ``access`` and ``tap``
   * - A ``tp_en`` change at a wrong edge still held by the check after the
       port has settled
     - ``uvl_cover_health.c_tp_change_held``
     - ``run_record_tp_change_held``, ``tp_change_early``,
       ``tp_change_early_capture``, ``tp_change_late``, ``tp_commit_*``,
       ``tp_stuck_bit``, ``tp_stuck_all_ones``, ``tp_seq_upset``,
       ``spec_tp_first_early``, ``spec_tp_first_late``,
       ``spec_tp_retry_late``, ``spec_tp_rerun_late``, unit test ``guard``
   * - A stream word compared with its parity at each ``C``, and the
       stream's last word compared
     - ``uvl_cover_count.c_stream_fold_c1``, ``c_stream_fold_c2``,
       ``c_stream_fold_c4``, ``c_stream_fold_c8``, ``c_stream_last_word``
     - ``topup_c1``, ``topup_c2``, ``topup_c4``, ``topup_c8``, unit test
       ``guard`` (``topup``)
   * - A flush in a top-up interval
     - ``uvl_cover_count.c_stream_flush``
     - ``topup_retry_intermittent``, ``topup_abort_flush``, unit test
       ``guard`` (``topup_flush``)
   * - A deterministic shift, the last deterministic slot of an interval
       with a pseudo-random tail, and the length check at the end of window
       ``D-1``
     - ``uvl_cover_count.c_stream_det_shift``, ``c_stream_tail_follows``,
       ``c_stream_end_check``
     - ``topup_mixed``, ``topup_d1``, unit test ``guard``
   * - Each check of cause 23 failing (an injection outside the
       deterministic slots, a deterministic slot without one, a wrong word
       count at the end), and causes 22 and 23 set and logged
     - ``uvl_guard_stream_check.c_outside_injection``,
       ``c_missing_injection``, ``c_length_wrong``,
       ``uvl_cover_count.c_stream_parity_error``,
       ``c_stream_length_error``, ``uvl_cover_guard.c_cause_stream_parity``,
       ``c_cause_stream_length``
     - ``topup_err_buffer_stuck``, ``topup_err_inject_stuck``,
       ``topup_err_d_stuck_seq``, ``topup_err_d_stuck_store``, unit test
       ``guard`` (``topup_fold``, ``topup_length``, ``topup_slots``)
   * - A stream wait in a run, one that a progress timeout ends, one that an
       OTP timeout ends, and a ``LOG_CLEAR`` while cause 22 or 23 is held
     - ``uvl_cover_guard.c_stream_wait``,
       ``c_stream_wait_progress_timeout``, ``c_stream_wait_otp_timeout``,
       ``c_clear_with_stream_cause``
     - ``topup_otp_slow``, ``topup_err_d_stuck_seq``,
       ``topup_err_stream_timeout``, unit test ``guard`` (``stream_wait``
       and the top-up fault cases)
   * - A deterministic slot waiting for stream bits, at a window's first
       slot and at an interval's first slot, a droop pause over a stream
       wait and over a top-up reseed, a top-up interval of one slot, a retry
       order with a top-up ``C`` in force, and a flush while the
       decompressor is ready
     - ``uvl_cover_seq.c_stream_wait``, ``c_stream_wait_window_first``,
       ``c_stream_wait_interval_first``, ``c_stream_wait_droop``,
       ``c_stream_droop_reseed``, ``c_stream_single_slot``,
       ``c_stream_retry``, ``c_stream_flush_word``
     - unit test ``seq`` (``topup_wait``, ``topup_droop``,
       ``topup_shapes``, ``topup_retry``, ``topup_flush``), and at the top
       level ``topup_otp_slow``, ``topup_droop_reseed``,
       ``topup_retry_intermittent`` and ``topup_abort_stream``

The tests of the top-up rows are the ones written to reach each point. Which
tests hit them in a run is in ``build/coverage/covers.txt``.

Result classes and causes
-------------------------

Every code of ``RESULT`` and every bit of ``CAUSE`` is raised by a
top-level test. The causes in bits 11 to 16 and 19 to 23 have no stimulus
at the ports, because they report a fault inside the block. The top-level tests
raise them by upsetting or holding a flop through VPI in the testbench
build. The other reasons
for cause 16 (the two copies of the guard's cause path disagreeing, a
``LOG_CLEAR`` command held for a fourth cycle, error outputs that are not
complementary) are left to unit test ``guard``, which forces a node of the
cause-path copy, a held ``LOG_CLEAR`` and a lost rail. The register file
issues ``LOG_CLEAR`` for one cycle per write, so the ports cannot hold it.

.. list-table::
   :header-rows: 1

   * - Result or cause
     - Test
   * - ``RESULT`` none, running
     - ``registers``, ``tap_refusal``
   * - ``RESULT`` pass, intermittent, fail
     - ``bist_l200``, ``retry_intermittent``, ``partition_fault``
   * - ``RESULT`` BIST fault, aborted, complete
     - ``otp_double_bit``, ``abort_shift``, ``mfg_complete``
   * - 0 signature mismatch
     - ``partition_fault``, ``retry_fail``
   * - 1 ``ABORT`` ending in the exit
     - ``abort_shift`` and the other ``abort_*`` tests
   * - 2 ``q_deny``
     - ``qdeny``
   * - 3 droop
     - ``droop_limit``, ``mfg_droop``
   * - 4 Q-channel timeout
     - ``qch_timeout``, ``qch_wake_timeout``
   * - 5 OTP timeout
     - ``otp_no_answer``
   * - 6 reset acknowledge timeout
     - ``rh_ack_never``, ``rh_ack_stuck``
   * - 7 progress timeout
     - ``progress_timeout``
   * - 8 OTP uncorrectable
     - ``otp_double_bit``, ``otp_read_error``, ``diag_table_uncorrectable``
   * - 9 bad header or record field
     - ``otp_bad_header``, ``record_stagger7``, ``xmask_table_*``
   * - 10 record index
     - ``record_index``
   * - 11 state not one-hot
     - ``inject_onehot_*`` (upset)
   * - 12 PRPG parity
     - ``inject_prpg_ring`` (upset)
   * - 13 MISR or compactor parity
     - ``inject_misr_bit``, ``parity_compact_*``, ``parity_misr_snapshot_tag``
       (upset)
   * - 14 count mismatch or capture train
     - ``inject_count_shifts`` (upset), ``guard_pipeline_capture`` (held
       capture setting)
   * - 15 configuration copy or low-toggle selection
     - ``inject_config_copy`` (upset), ``guard_pipeline_toggle`` (held
       selection bit)
   * - 16 compare rails disagree
     - ``inject_compare_tree_a``, ``inject_compare_tree_b`` (stuck flop)
   * - 17 ``clk_b`` phase lost
     - ``reset_rst_b_n``, ``reset_rst_b_n_idle``, ``reset_rst_b_n_held``
   * - 18 ``ABORT`` ending in a quiesce cancel
     - ``abort_quiesce``
   * - 19 test-point enable or mode
     - ``tp_stuck_bit``, ``tp_stuck_all_ones`` (held ``tp_en`` flop),
       ``tp_mode_stuck`` (held ``tp_mode`` flop)
   * - 20 run status
     - ``status_report_stuck_high``, ``status_report_stuck_low`` (held
       report)
   * - 21 run record
     - ``run_record_form_*`` (held record form), ``run_record_running_idle``
       and ``run_record_ending_reset_pin`` (held log flags)
   * - 22 stream word parity, 23 stream length
     - ``topup_err_buffer_stuck``, ``topup_err_inject_stuck`` (held buffer
       and injection register bits), ``topup_err_d_stuck_seq`` and
       ``topup_err_d_stuck_store`` (held ``D``). These tests accept either
       stream cause (or cause 7 for a raised ``D``), so each of 22 and 23
       alone is raised by unit test ``guard`` (``topup_fold``,
       ``topup_length``, ``topup_slots``)

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``prpg``
     - ring sequence against a polynomial model, reseed in mid-stream, phase
       shifter (every ``chain_si`` bit once loaded after reset), group hold,
       injection, parity prediction in every cycle
   * - ``xmask``
     - mask switch at the exact unload boundary, shadow load never leaking
       early, one-pattern intervals
   * - ``compact``
     - a single-chain error reaching exactly its three MISR inputs for every
       chain, masked random values leaving the output unchanged, tester
       outputs, tag latency and no parity check error in legal traffic. One
       bit of each of the 14 checked registers and parity bits is flipped
       for one edge in each mode and must set the check error at the next
       edge (within the delay line's length for its own registers), which is
       kept until reset, and a power-on state that the parity bits do not
       match must set nothing before the first sample
   * - ``misr``
     - folding against a polynomial model, interval restart, snapshot, a
       forced MISR flop caught by the parity duplicate, the compactor's check
       error and a wrong snapshot tag parity reported in both modes
   * - ``seq``
     - slot schedule and data per shift, tags, staging order, flush, record
       wait, retry, stop, exit and cancel, droop pause, every legal capture
       setting in both modes and for two and three scan-enable stages. A
       monitor checks ``tp_en`` at every shift edge and capture pulse against
       the word of the pattern's interval (``TP_ENABLE`` in manufacturing
       mode), a change only one edge before an interval's first shift with
       ``scan_en`` high on both sides and never inside a train, zero outside
       the windows, in the exit and in the safe state, and ``TP_APPLIED``
       equal to the port. The runs use a different word in each interval and
       one interval at zero, with retries and re-runs, an ``ABORT`` at every
       cycle from a capture strobe to past the end of the train, and the safe
       state forced in a window and inside a train. The top-up cases
       (``topup_shapes``, ``topup_wait``, ``topup_retry``, ``topup_droop``,
       ``topup_flush``, ``topup_mfg``) run against a decompressor model with
       random stream delays and check the stream step of every slot, the
       last mark, the ring data, every wait at a slot boundary, the flushes
       and manufacturing runs with top-up records
   * - ``occ``
     - pulse placement for every legal setting, glitch-free gating, handover
       off time, stop at a pulse boundary, ``clk_b`` phase loss, and
       ``tp_mode`` against the testbench's own clock state: low in reset,
       high only under test control and at every test pulse, high once the
       takeover is answered, low after the handback and for good once the
       safe state is forced
   * - ``isol``
     - entry and exit order, quiesce cancel on deny and abort, timeout exit,
       backstop from every state, droop pause, resume and limit
   * - ``store``
     - SECDED on every bit position, single and double errors in seed,
       signature and control words, header and record checks (a double
       error in the header's check bits must leave ``header_ok`` low),
       prefetch, restart and stop, with 12-word records. Record word 11
       reaches the sequencer with every one of its 72 code bits flipped in
       turn, and a double error in it, or in it and a check bit, is reported as
       uncorrectable after the records before it have been presented. The
       top-up cases read 13-word records and streams: legal top-up words
       and streams in order (``topup_records``), every illegal word 12
       (``topup_word``), lengths one word off (``topup_length``), left-over
       bits (``leftover``), stream read errors (``stream_errors``), the
       order, priority and prefetch of stream reads (``stream_order``,
       ``stream_priority``, ``stream_prefetch``), flushes with reads in
       flight and a full or empty buffer (``stream_flush``), retries and
       re-runs (``stream_retry``) and a slow OTP (``stream_slow``)
   * - ``access``
     - reset values, refusals, ownership, run lock, same-cycle APB and TAP
       requests, an access in the first cycle after reset, watchdog writes
       one below and at each minimum, ``TP_ENABLE`` (16 bits kept, refused
       under the run lock and from the non-owner, from both sides in one
       cycle, back to 0 when a side takes ownership), ``TP_APPLIED``, and
       the guard's safe state shown in ``STATUS.RUN_ACTIVE`` and
       ``STATUS.ISOLATED`` without holding the run lock
   * - ``guard``
     - compare trees and class paths under forced faults, the configuration
       copy, counts, the stuck-index case, watchdogs, retry policy, retry
       counts of the log stuck at 0 (bounded per interval and per run),
       classification, backstop with a stuck sequencer or isolation unit
       and the log it leaves (final result, cause 14, ``LOG_CLEAR`` refused,
       ``log_t.safe_hold`` set after a ``START`` and clear without one). A
       ``LOG_CLEAR`` after a train or selection fault logs the cause again
       and the error pair never reads ``(0, 1)`` in any cycle after it.
       For the test points the testbench commits a word at each interval's
       first shift as the sequencer does and checks cause 19 for a port that
       differs from the commit, a commit that takes a wrong word, a word
       shown before a run's first commit or left on the port at the exit, a
       port that keeps its word in the safe state while the sequencer's own
       flop clears, ``tp_mode`` held low in a run or low for one capture
       cycle, and ``tp_mode`` high outside a run, held or for one cycle. The
       idle case is logged and refuses ``START``, and after ``LOG_CLEAR`` a
       held fault comes back and a glitch does not. The low-toggle and
       capture-train checks see the testbench's own selection and trains,
       with the next record shown on the store port from an interval's first
       window. They run through every legal capture setting and share
       without a false alarm, and each fault in the held groups (a flipped
       group, a held last or reseed step, a share one too high, a selector
       that skips a step or runs on over a retry, a group held in a
       manufacturing run) or in the trains (an extra A pulse in both modes, a
       missing B pulse, the order swapped, a wider stagger in either order)
       gives a BIST fault with exactly its cause, which comes back after
       ``LOG_CLEAR`` until ``rst_n``. A train that the exit cuts short is not
       checked. The top-up cases drive injections, ``word_done`` and
       flushes from a stream model: clean runs at every ``C`` (``topup``), a
       flipped slice, also in a partial last word (``topup_fold``), a word
       short, a word over and a missing last flag (``topup_length``), an
       injection into the tail or a pseudo-random interval and a missing one
       (``topup_slots``), retries over a cut window (``topup_flush``), held
       groups (``topup_toggle``) and stream waits with and without a read
       outstanding and past the pulse limit (``stream_wait``). Each fault
       gives exactly its cause, held through ``LOG_CLEAR`` until ``rst_n``.
       An OTP read carried into the next run is timed from that run's start
       and not between runs, with the ``START`` swept from 4 cycles before
       to 8 after the read's own bound (``otp_carried``), and the wait for
       every port to return to ``Q_RUN`` shares the Q-channel bound with the
       answer wait, restarted at the request (``ready_wait``)
   * - ``wrap``
     - clock gate without glitches, four-phase handshake under every reset,
       ``rst_n`` swept in quarter ``clk`` periods over the cycle between the
       answer load and the acknowledge. The stale flag that ``rst_n`` sets
       there crosses to ``tck`` behind the answer word, through its own
       synchronizer, and ``tck`` must take one or the other
   * - ``tap``
     - the TAP controller bit by bit against the testbench's own state
       machine, IDCODE, BYPASS, Capture-IR, ``REG_ACCESS`` reads and writes,
       the poll rule and ``OVERRUN``, ``trst_n`` in mid-access, a request
       held through ``rst_n``, the stable answer, ``VERSION`` 1.5, and no
       ``OVERRUN`` or ``BUSY`` on any access of the register checks
   * - ``decomp``
     - the decompressor and the ring generator on the manufacturing slot
       schedule, the ring held at zero through the sync slots, and the
       unpacker against a model that takes slot ``s`` from stream bits
       ``s*C`` to ``s*C+C-1`` (``stream_channels``, ``stream_slow``,
       ``stream_last``, ``stream_run_out``, ``stream_flush``)
   * - ``diag``
     - group parity accumulation against the testbench's own parity, the
       table compare, the fail FIFO full and dropping, a push and a pop in one
       cycle, ``LOG_CLEAR``, re-runs cut short

Mutants
-------

``make mutants`` applies each row of the mutant table (deliberate test bugs,
one line each) to a copy of the RTL and runs the unit test named in the row.
A row is killed when that test fails, including by its cycle watchdog or a
bound assertion. A build error or a wall-clock time-out is not a kill. The
rows were drawn once with ``shuf`` (``scripts/mutant_draw.sh``), three per
unit, about half in control logic, and the table was committed before the
first run.

The test column names a whole unit testbench (``unit/guard``) or one case of
it (``unit/guard:idle``). A case is one part of the testbench's sequence, and
the testbench runs that part alone after its reset when its ``TestCase``
parameter names it (``make test`` leaves the parameter empty and runs every
case). We use a parameter rather than a plusarg so that Verilator drops the
other cases, because they are most of the build. The whole ``tb_guard`` takes
about 21 s of Verilator and 590,000 lines of C++, and its ``idle`` case about
1 s and 12,000 lines. A row names a case only after a run in which that case
failed on the mutant. The cases together make exactly the checks of the whole
run (7,479 in ``tb_guard`` at seed 1).
``tb_guard`` has the cases ``runs``, ``idle``, ``watchdogs``, ``forced``,
``reset``, ``manufacturing``, ``test_points``, ``stuck``, ``rerun``,
``rails``, ``stimulus`` and ``random``, and ``tb_compact`` has ``words``,
``traffic``, ``manufacturing`` and ``flips``. ``make mutants`` runs the
proofs in the same pool as the baselines, because a proved row needs no
baseline, and then the rows that run a whole testbench ahead of the rows that
run one case, so that no long row is left running alone at the end.

A row whose status names an ``eqy`` script is proved equivalent instead of
tested. The proof compares the original and the mutated copy with the engine
that its script names, and every engine used proves the equivalence for
every depth:

.. list-table::
   :header-rows: 1

   * - Engine
     - Rows
   * - ``smtbmc``, base case and induction at depth 5
     - ``occ-01``
   * - Yosys's own SAT induction (``eqy`` strategy ``sat``), depth 5 on each
       of the unit's 306 partitions
     - ``compact-18``
   * - Yosys's own SAT induction, depth 2 on the whole guard
     - ``guard_compare-01``
   * - PDR (``abc pdr``)
     - ``guard_backstop-01``, ``guard_watchdog-01``
   * - signal correspondence, then PDR (``abc scorr; pdr``)
     - ``prpg-05``, ``guard_stimulus-07``, ``guard_stimulus-09``

Signal correspondence merges the register pairs of the two copies that it
proves equal from reset, so PDR works only on the few registers that the
mutant reaches. An undecided or failed proof counts as a survivor.
``prpg-05`` uses PDR, because its base case at depth 5 took the solver over
ten minutes on its own. Four rows are proved this way: a domain-B train end moved by
one edge of the wrong parity in ``uvl_occ``, the reset value of a compare rail
that the guard reads only with its valid bit, the reset value of the
backstop's exit flag, which is read only together with a flag that a run must
set first, and the reset value of the watchdog's registered Q-channel wait,
whose one extra count after reset cannot reach a legal ``WDOG_QCH``. One row
is waived: the reset value of the droop warning synchronizer in ``uvl_isol``
lasts two cycles after ``rst_n``, while the warning is read only during the
windows of a run, which cannot start that early. Later draws added rows for
the new units and lines, and rows whose line moved follow it with their text
unchanged. The table of release 1.1 held 84 rows. Nine were drawn on the lines
of the test points, the watchdog minimums and the handshake's stale flag
(``scripts/mutant_draw.sh`` with ``MUTANT_LINES``, which limits the draw to a
line range), and the rows whose lines moved with those changes follow them
(``scripts/mutant_follow.sh`` moves a row to the one line that holds its text,
and the five rows whose text is on two lines were set by hand to the line of
the same shift as the rest of their file). The ``make mutants`` run of release
1.1's ``.ci/run`` gave 79 killed by tests, 4 proved equivalent and 1 waived.

Release 1.2 removed ``compact-01`` and ``compact-02``, whose lines (the stage
1 enables) are gone, and drew 17 rows on the new checks (``compact-06`` to
``compact-12``, ``misr-06``, ``misr-07``, ``guard_stimulus-01`` to
``guard_stimulus-06``, ``guard-03`` and ``guard-04``). The change that loads
the error rails at ``LOG_CLEAR`` removed ``guard_rail-01``, whose line is gone,
and added six rows on its lines (``guard_rail-02``, ``guard_rail-03``,
``guard_log-02``, ``guard_log-03``, ``access_regs-08`` and
``access_regs-09``). A further 79 rows, one on every other new or changed line
of the release that an operator of the list reaches, were then chosen line by
line instead of drawn, so that every line of the new checks has a row. They
follow a comment line at the end of the table, which then held 183 rows. Lines that no operator reaches
(declarations, port connections, the narrower ``RISE_W`` and the unary parity
reductions) have no row.

These 79 rows were run on their own (``scripts/mutant_run.sh`` on a table of
those rows, two at a time). Four of them first survived the unit tests and
were killed once the tests were extended. ``tb_compact`` now plants a stage 1
word and a tester level that their parity bits do not match at the first edge
after reset (``compact-14``, ``compact-16``). ``tb_guard`` now shows the next
record's capture setting on the store port from an interval's first window, as
the store does (``guard_stimulus-34``), and adds an A-first wide-stagger run
to its B-first ones (``guard_stimulus-54``). With those tests, 65 rows are
killed by their unit test and 2 are proved equivalent by ``eqy``:
``compact-18`` (both sync words have four ones, so their parity bits are the
same constant) and ``prpg-05`` (the extra pass of the loop writes past the
last chain input). ``guard_stimulus-07`` and ``guard_stimulus-09`` (the reset
values of the registered ring step and record commit) are proved equivalent
under legal inputs, by PDR in about ten minutes each. Their wrapper
(``dv/mutants/eqy/uvl_stimulus_env.sv``) resets the unit in the first cycle
and keeps every sequencer and clock controller event low until the first run
start, as a legal run does.

Ten rows of ``uvl_guard_stimulus`` then still survived ``tb_guard``. Each
changes a value that, by our reading of the RTL, never reaches the unit's
errors in a legal run, for the reason given in its row below. An ``eqy`` proof
with the same wrapper was written and run for ``guard_stimulus-08`` and was
still undecided when the runner's 20-minute limit stopped it. Instead of
proofs, the unit now has its own bound checker, ``uvl_guard_stimulus_check``,
whose assertions state what its flags hold in every run: each registered
event equals the event of the cycle before and is clear in the first cycle
after ``rst_n`` (``a_events_clear_after_reset``, ``a_events_registered``), the
load-window flag stays clear from ``rst_n`` and from a run start until the
run's first window start (``a_load_window_after_window_start``), a train is
open only after a capture start of the same run
(``a_train_open_after_start``), and the registered shift pulse closes it
(``a_train_closed_at_shift``). With the checker bound, the ten rows were run
again on their own (``scripts/mutant_run.sh``, two at a time), and
``tb_guard`` failed on each with the assertion named in the table. Of the 79
rows, 75 are now killed by their unit test and 4 are proved equivalent, and
none survives. At that point the whole table had not been run again with
``make mutants``.

Release 1.4 drew 85 rows on the new and changed lines of the guard's log,
second copy, health checks and backstop, and of the register file's lock
(``scripts/mutant_draw.sh`` with ``MUTANT_LINES``, and one row on every other
such line that an operator reaches), and the rows whose lines moved follow
them. The table then held 291 rows. On the final sources ``make mutants``
killed 272 by their tests and proved 18 equivalent with ``eqy``, ten of them
new (``guard_log-08``, ``guard_log-13``, ``guard_health-29`` and seven rows
of ``uvl_guard_shadow``, each a reset value or term that no legal run can
reach). ``isol-03`` stays the one waived row. The guard bench gained the
``backstop_lock`` case for the rows on the run lock term.

Release 1.5 drew 68 rows on the new and changed lines of the top-up
intervals: 24 in the store (``uvl_store_stream``, ``uvl_store_topup`` and
the stage and stream wiring of ``uvl_store``), 14 in the sequencer
(``uvl_seq_stream``, the stream lines of ``uvl_seq`` and its slot
pipeline), 10 in the decompressor, 18 in the guard (``uvl_guard_stream``,
the deterministic-slot count of ``uvl_guard_count`` and one line of
``uvl_guard_stimulus``) and 2 in the register file, whose two new lines no
operator reaches, so its two rows fell on older lines of the same range.
The rows whose lines moved follow them. Where a moved line's text now
occurs twice in its file, the row took the occurrence with the same two
lines in front of it as in release 1.4. Seven of the new rows first
survived. ``decomp-05`` (the reset value of the
word-done flag's last bit) is killed since the decompressor bench checks
every output in reset. ``guard_stream-02`` and ``guard_count-13`` change
reset values that a run start or the first edge overwrites before any read,
and ``eqy`` proves them equivalent over ``uvl_guard_count`` with the stream
checks. The other four are killed by new assertions in the bound checkers:
the walk's done flag against the checker's own copy
(``a_walk_done``, ``store_stream-01``), the guard's last-word flag against
its copy (``a_last_seen``, ``guard_stream-04``), the fold unarmed outside a
run and at a run start (``a_fold_unarmed_outside_run``,
``guard_stream-10``), and no deterministic slot after the last shift of
window ``D-1`` (``a_no_slot_after_last_window`` in the new
``uvl_guard_count_check``, ``guard_count-14``). The 16 new guard rows that
run a test name the bench case that kills each (``topup_length``,
``topup_fold`` or ``topup_flush``) instead of the whole bench, which takes
about four times as long. The proof of ``guard_compare-01`` now reads the
guard's stream module as well.

On the current sources the table holds 366 rows. ``guard_watchdog-02`` left
it because its line is gone. ``guard_watchdog-03`` and ``guard_watchdog-04``
were added on the restart of the OTP timer at a run start and of the
Q-channel timer at a request, and each is killed by the guard bench case
that it names (``otp_carried`` and ``ready_wait``). ``store-02`` names the
store bench case ``errors``, whose sub-case with both errors in the header's
check bits and a good header in the data bits kills it. Two rows each on
the changed lines of ``uvl_store``, ``uvl_store_table`` and
``uvl_guard_backstop`` (``store-10``, ``store-11``, ``store_table-02``,
``store_table-03``, ``guard_backstop-07`` and ``guard_backstop-08``) were
drawn on those lines alone, and each is killed by the case it names. The
hold of the OTP timer between runs is on a line that no operator of the
table reaches. ``make mutants`` on two cores took 1,920 s and printed
``366 mutants, 365 killed, 0 problems``: 345 rows killed by their tests, 20
proved equivalent and ``isol-03`` waived.

The rows below are those of release 1.2.

.. list-table::
   :header-rows: 1

   * - Row
     - Change
     - Why no legal run sees it at the errors
     - Assertion that fails
   * - ``guard_stimulus-08``
     - reset value of the registered window start 1
     - it moves the pattern count and may set the load-window flag before any
       run, and the first run start resets both before any ring step
     - ``a_events_clear_after_reset``
   * - ``guard_stimulus-10``
     - reset value of the registered reseed step 1
     - it masks a ring step in the first cycle after reset, and no ring step
       comes before a run starts
     - ``a_events_clear_after_reset``
   * - ``guard_stimulus-11``
     - reset value of the registered capture start 1
     - it opens a train with the reset value of the committed setting, and the
       first run start closes the train before any check, which needs a run
     - ``a_events_clear_after_reset``
   * - ``guard_stimulus-12``
     - reset value of the registered A pulse 1
     - a pulse is counted only in an open train, and no train is open in the
       first cycle after reset
     - ``a_events_clear_after_reset``
   * - ``guard_stimulus-13``
     - reset value of the registered B pulse 1
     - as for ``guard_stimulus-12``
     - ``a_events_clear_after_reset``
   * - ``guard_stimulus-14``
     - reset value of the registered shift pulse 1
     - it closes a train in the first cycle after reset, when none is open
     - ``a_events_clear_after_reset``
   * - ``guard_stimulus-19``
     - reset value of the load-window flag 1
     - the first run start clears the flag, and no ring step comes before a
       run starts
     - ``a_load_window_after_window_start``
   * - ``guard_stimulus-21``
     - load-window flag set instead of cleared at a run start
     - the run start also clears the share, so the expected selection is empty
       either way until the first window start sets the flag again, except in
       the cycle after the run start, when no ring step comes
     - ``a_load_window_after_window_start``
   * - ``guard_stimulus-36``
     - reset value of the open-train flag 1
     - the first run start closes the train, and a check needs a run
     - ``a_train_open_after_start``
   * - ``guard_stimulus-49``
     - a train kept open at the first shift after it
     - each later shift and the next capture start repeat the compare on the
       same counts and setting, which has already been made. A train whose
       compare an exit or a stop suppressed is followed by no shift in the
       same run
     - ``a_train_closed_at_shift``

The whole table of 183 rows then ran in this release's ``.ci/run``
(``make mutants``, eight at a time): 174 rows killed by their tests, 8
proved equivalent (``occ-01``, ``guard_compare-01``, ``guard_backstop-01``,
``guard_watchdog-01``, ``compact-18``, ``prpg-05``, ``guard_stimulus-07``
and ``guard_stimulus-09``) and ``isol-03`` waived. The first run found the
proof of ``guard_compare-01`` undecided, because its file list lacked the
new stimulus unit of the guard, which it now reads.

With the cases named in the table, ``make mutants`` ran the whole table on
two cores (``taskset -c 0,1`` with ``MUTANT_JOBS=2``) in 2,473 s, while
layouts loaded the other cores of the machine: 174 rows killed by their
tests, 8 proved equivalent and ``isol-03`` waived. Its processes used 4,125 s
of user and 605 s of system CPU time. The baselines took about 460 s, because
each case compiles its own C++ from an empty cache, and the rows took the
rest. The eight proofs are now over half of the rows' time (2,038 of 3,934
s, most of it ``guard_stimulus-07`` and ``guard_stimulus-09`` at about ten
minutes each), and a guard row that runs one case takes 5 to 15 s against
about 30 s for the whole testbench. The proofs of ``guard_stimulus-07`` and
``guard_stimulus-09`` had stopped reading their wrapper after the record port
of ``uvl_guard_stimulus`` was renamed, and the wrapper now connects the new
port.

The table has since grown to 201 rows with the rows of the run-report and
change-edge checks. We then moved the slow proofs to faster engines, each still
a proof for every depth, and timed each proof alone with ``eqy`` pinned to
core 0 or core 1 while the other of the two ran another proof:

.. list-table::
   :header-rows: 1

   * - Row
     - Engine before
     - Time before
     - Engine now
     - Time now
   * - ``occ-01``
     - ``smtbmc``, depth 5
     - 5 s
     - unchanged
     - 5 s
   * - ``guard_backstop-01``
     - ``abc pdr``
     - 1 s
     - unchanged
     - 1 s
   * - ``guard_watchdog-01``
     - ``abc pdr``
     - 23 s
     - unchanged
     - 23 s
   * - ``guard_compare-01``
     - ``smtbmc``, depth 5
     - 210 s
     - ``sat``, depth 2
     - 39 s
   * - ``compact-18``
     - ``smtbmc``, depth 5
     - about 400 s (earlier run)
     - ``sat``, depth 5
     - 45 s
   * - ``prpg-05``
     - ``abc pdr``
     - 95 s
     - ``abc scorr; pdr``
     - 51 s
   * - ``guard_stimulus-07``
     - ``abc pdr``
     - 537 s
     - ``abc scorr; pdr``
     - 7 s
   * - ``guard_stimulus-09``
     - ``abc pdr``
     - about 600 s (earlier run)
     - ``abc scorr; pdr``
     - 7 s

The earlier run is the two-core ``make mutants`` above, and those two rows
were not timed alone with the old engine. Signal correspondence did not help
everywhere. In front of PDR it left ``guard_watchdog-01`` and
``guard_compare-01`` undecided after ten minutes each, so the first keeps plain
PDR and the second uses SAT induction. To check that the new proofs still find a
difference, each new proof file was run on a copy of the RTL with a change
that does reach an output, and each reported the designs not equivalent:
``guard_stimulus-04`` under the proof of ``guard_stimulus-07``, ``compact-17``
under that of ``compact-18``, ``prpg-02`` under that of ``prpg-05``, and the
rail B flop loaded with the inverted mismatch under that of
``guard_compare-01``. The proof of ``guard_stimulus-09`` uses the engine of
``guard_stimulus-07`` and was not run on such a copy.

With these proofs, ``make mutants`` ran the whole table on two cores
(``taskset -c 0,1`` with ``MUTANT_JOBS=2``), from an empty build folder and an
empty compile cache, while layouts and other runs loaded the other six cores
(load average about 23). It took 1,254 s and printed
``201 mutants, 200 killed, 0 problems``, which is 192 rows killed by their
tests, 8 proved equivalent and ``isol-03`` waived. No row changed its result.
Its processes used 1,869 s of user and 607 s of system CPU time. The proofs and
the baselines shared the first 454 s, and the rows took the other 797 s.
The baseline of ``tb_tap`` alone took 116 s. In ``.ci/run``, ``make test``
fills the same compile cache first, and a whole testbench built from the
main tree then hits it for every object (``tb_xmask`` in 4 s after its 34 s
baseline in this run), so the twelve baselines of whole testbenches should
take less there than here.

The fixes of rows C4 and C5 of the design review added five rows for their
new lines: ``guard-07`` and ``guard-08`` on the ``LOG_CLEAR`` mask, killed by
the guard bench's case ``log_clear_backstop``, and ``guard_health-15`` to
``guard_health-17`` on the copy's commit edge, killed by ``tp_commit_lost``.
Each was run alone on a one-row table before it went in, with the rows of
``uvl_guard_health`` and ``uvl_guard_backstop`` whose lines moved. The proof
of ``guard_backstop-01`` now compares the backstop's arm output as well, and
``guard_health-07`` (the safe-state edge of the change check) survived the
new copy until the guard bench gained a case in which a word is dropped as
the isolation exit starts, which only the change check sees.

In the two-core ``.ci/run`` of this release (``taskset -c 0,1``, a clean
clone and an empty ``HOME``, with layouts and the self-fault campaign on the
other six cores), ``make mutants`` took 1,067 s for the 206 rows and printed
``206 mutants, 205 killed, 0 problems``, which is 197 rows killed by their
tests, 8 proved equivalent and ``isol-03`` waived. The whole ``.ci/run``
took 33 min 49 s there. On all eight cores of an otherwise idle machine,
from a clean clone with an empty ``HOME``, ``make mutants`` took 243 s and
the whole ``.ci/run`` 8 min 52 s, with the same result.

Coverage
--------

Every simulation build of ``make test`` is compiled with Verilator's
``--coverage-line`` and ``--coverage-user`` (``VL_COVERAGE_FLAGS`` in the
Makefile and in ``dv/top/top.mk``). A unit test writes ``coverage.dat`` in its
run folder, and a top-level test writes one ``coverage_N.dat`` for each
harness it builds, because a test such as ``capture_sweep`` builds several.
``make coverage`` runs no simulation. It merges these files with
``verilator_coverage`` and reports the shipped RTL, which is the files of
``rtl/uvl_top.f``. Checkers and testbenches are not counted. The counts of one
source position are added over every instance and every build, so the figure
of a unit comes from its unit test and the top-level tests together.

``make coverage`` fails when:

* a unit or top-level test of the list left no counts;
* the line or the branch figure of the shipped RTL is below 90%;
* a cover property in the bound checkers was never hit, or a cover label of
  ``rtl/check/uvl_cover_*.sv`` is missing from the counts;
* an exclusion does not match exactly one line, or excludes no point.

The counts of an earlier run are deleted before the first test of ``make
test`` starts, so a test that crashed or timed out cannot pass on old counts.
Given on one command line with ``make test``, ``make coverage`` waits for the
tests.

Verilator places a line point on every block of statements (a process body,
each branch of an ``if``, each case item) and a branch point on each arm of an
``if`` and of a conditional operator, including an ``else`` that is not
written. The figures count these points. ``verilator_coverage --write-info``
also writes an lcov file (``build/coverage/coverage.info``) for ``genhtml``,
but on a line with several points it writes one BRDA record per point and
instance, so the branch figure is not taken from it. The report, the missed
points and the tests that hit each cover property are written to
``build/coverage``.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds every exclusion with its reason. An
exclusion names a source line by its text, or a range of lines by the text
of its first and last line, so it follows the code when the file changes.
There are seven:

* three constant functions (``cfg_reset_value`` and the two SECDED tables),
  which are evaluated at elaboration only;
* the default item of the TAP state decode, which no value selects because the
  16 states fill the 4-bit encoding;
* three branches that are unreachable by design: the hold of a full drain
  count in ``uvl_seq``, the hold of an expired wait count in ``uvl_isol``, and
  the branch after the header read in ``uvl_store`` that finds the first
  interval beyond the last one.

Results
~~~~~~~

The figures below were measured by ``make coverage`` after ``make test``
(``SEED=1``, 14 unit tests and 315 of the 316 top-level tests, 597 count files) in
the two-core ``.ci/run`` of this release.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``rtl/uvl_table_pkg.sv``
     - none
     - none
   * - ``rtl/uvl_pkg.sv``
     - none
     - none
   * - ``rtl/uvl_tap_pkg.sv``
     - none
     - none
   * - ``rtl/wrap/uvl_clock_gate.sv``
     - 100.0% (1 of 1)
     - 100.0% (2 of 2)
   * - ``rtl/wrap/uvl_sync.sv``
     - 100.0% (1 of 1)
     - 100.0% (2 of 2)
   * - ``rtl/wrap/uvl_reset_sync.sv``
     - 100.0% (1 of 1)
     - 100.0% (2 of 2)
   * - ``rtl/wrap/uvl_handshake.sv``
     - 100.0% (18 of 18)
     - 100.0% (30 of 30)
   * - ``rtl/wrap/uvl_fifo.sv``
     - 100.0% (6 of 6)
     - 100.0% (8 of 8)
   * - ``rtl/uvl_tap_ctrl.sv``
     - 100.0% (21 of 21)
     - 100.0% (32 of 32)
   * - ``rtl/uvl_tap_ir.sv``
     - 100.0% (6 of 6)
     - 100.0% (4 of 4)
   * - ``rtl/uvl_tap_access.sv``
     - 100.0% (8 of 8)
     - 100.0% (6 of 6)
   * - ``rtl/uvl_tap.sv``
     - 100.0% (11 of 11)
     - 100.0% (8 of 8)
   * - ``rtl/uvl_access_regs.sv``
     - 95.1% (78 of 82)
     - 100.0% (44 of 44)
   * - ``rtl/uvl_access.sv``
     - 100.0% (1 of 1)
     - 100.0% (6 of 6)
   * - ``rtl/uvl_seq_window.sv``
     - 100.0% (20 of 20)
     - 100.0% (16 of 16)
   * - ``rtl/uvl_seq_capture.sv``
     - 100.0% (15 of 15)
     - 100.0% (14 of 14)
   * - ``rtl/uvl_seq_toggle.sv``
     - 100.0% (4 of 4)
     - 100.0% (6 of 6)
   * - ``rtl/uvl_seq_slot.sv``
     - 100.0% (5 of 5)
     - 100.0% (4 of 4)
   * - ``rtl/uvl_seq.sv``
     - 100.0% (61 of 61)
     - 100.0% (38 of 38)
   * - ``rtl/uvl_decomp.sv``
     - 100.0% (5 of 5)
     - 100.0% (4 of 4)
   * - ``rtl/uvl_prpg.sv``
     - 100.0% (13 of 13)
     - 100.0% (14 of 14)
   * - ``rtl/uvl_xmask.sv``
     - 100.0% (16 of 16)
     - 100.0% (18 of 18)
   * - ``rtl/uvl_compact.sv``
     - 100.0% (24 of 24)
     - 100.0% (20 of 20)
   * - ``rtl/uvl_misr.sv``
     - 100.0% (11 of 11)
     - 100.0% (14 of 14)
   * - ``rtl/uvl_store_secded.sv``
     - 100.0% (6 of 6)
     - 100.0% (8 of 8)
   * - ``rtl/uvl_store_read.sv``
     - 100.0% (4 of 4)
     - 100.0% (10 of 10)
   * - ``rtl/uvl_store_table.sv``
     - 100.0% (25 of 25)
     - 100.0% (46 of 46)
   * - ``rtl/uvl_store.sv``
     - 100.0% (34 of 34)
     - 100.0% (60 of 60)
   * - ``rtl/uvl_occ.sv``
     - 100.0% (37 of 37)
     - 100.0% (36 of 36)
   * - ``rtl/uvl_isol.sv``
     - 100.0% (56 of 56)
     - 100.0% (56 of 56)
   * - ``rtl/uvl_guard_timer.sv``
     - 100.0% (4 of 4)
     - 100.0% (4 of 4)
   * - ``rtl/uvl_guard_watchdog.sv``
     - 100.0% (1 of 1)
     - 100.0% (2 of 2)
   * - ``rtl/uvl_guard_compare.sv``
     - 100.0% (18 of 18)
     - 100.0% (20 of 20)
   * - ``rtl/uvl_guard_stimulus.sv``
     - 100.0% (20 of 20)
     - 100.0% (36 of 36)
   * - ``rtl/uvl_guard_count.sv``
     - 100.0% (43 of 43)
     - 100.0% (34 of 34)
   * - ``rtl/uvl_guard_health.sv``
     - 100.0% (12 of 12)
     - 100.0% (22 of 22)
   * - ``rtl/uvl_guard_clear.sv``
     - 100.0% (10 of 10)
     - 100.0% (8 of 8)
   * - ``rtl/uvl_guard_rail.sv``
     - 100.0% (8 of 8)
     - 100.0% (8 of 8)
   * - ``rtl/uvl_guard_shadow.sv``
     - 100.0% (8 of 8)
     - 100.0% (6 of 6)
   * - ``rtl/uvl_guard_log.sv``
     - 100.0% (61 of 61)
     - 100.0% (30 of 30)
   * - ``rtl/uvl_guard_backstop.sv``
     - 100.0% (10 of 10)
     - 100.0% (16 of 16)
   * - ``rtl/uvl_guard.sv``
     - 100.0% (3 of 3)
     - none
   * - ``rtl/uvl_diag.sv``
     - 100.0% (16 of 16)
     - 100.0% (20 of 20)
   * - ``rtl/uvl_top.sv``
     - none
     - none

In all, 99.5% of lines (833 of 837) and 100.0% of branches (834 of 834)
are covered, with 9 exclusions, over ``make test`` on the current sources
(the per-file rows above are release 1.3's). The new files of
the top-up intervals (``uvl_store_stream.sv``, ``uvl_store_topup.sv``,
``uvl_seq_stream.sv`` and ``uvl_guard_stream.sv``) have every line and
branch covered. The package files and ``uvl_top.sv`` hold
no points. Four points are
missed, the two case items of ``is_mapped`` and ``is_config`` in
``uvl_access_regs.sv`` each, whose body is a ``return``. Every register
access runs them, but Verilator 5.052 places the counter after the
``return``, so they never count (a small example shows the same). They are
left in the figures. Every branch is taken, the restart branch of
``uvl_store.sv`` that release 1.0 missed included.

Every one of the 231 cover properties is hit, so ``make coverage`` passes.
``partition_selftest`` runs only the testbench's partition model and leaves
no counts, so ``make coverage`` leaves it out.

Cost
~~~~

The coverage counters slow both the builds and the runs. The figures below
are CPU seconds (user time) of the same build or test with and without
``VL_COVERAGE_FLAGS``, measured one after the other on the shared 8-core
machine, whose load average was about 28 at the time, so wall times were
longer. They were taken before ``scope.vlt`` left the testbenches and
checkers out of the instrumentation.

.. list-table::
   :header-rows: 1

   * - Build or test
     - Without coverage
     - With coverage
   * - Top-level harness build
     - 126 s
     - 189 s
   * - Unit test ``seq`` build
     - 81 s
     - 114 s
   * - ``capture_sweep``
     - 1.7 s
     - 2.3 s
   * - ``mfg_compressed_l200``
     - 8.5 s
     - 12.5 s
   * - ``mfg_capture_sweep``
     - 6.6 s
     - 13.2 s
   * - ``tap_rst_n_held``
     - 14.3 s
     - 26.9 s
   * - ``tap_tck_slow``
     - 19.8 s
     - 34.5 s

Builds take about 1.4 to 1.5 times as long and the long tests 1.4 to 2 times
as long. The unit builds, not the tests, set the length of ``make test``.
Verilator's ``--build`` passes its ``-j`` to a make that joins the jobserver
of ``make -j2``, so one unit build takes both job slots and the unit builds
run one after the other. The wall times of two runs of ``make -j2 VL_JOBS=2
test`` with coverage, at the same machine load, were:

.. list-table::
   :header-rows: 1

   * - Run
     - ``make test``
     - Unit builds added up
     - ``tap`` unit build
   * - 147 top-level tests, testbenches instrumented
     - 40.5 min
     - 58 min
     - 26 min
   * - 171 top-level tests, with ``scope.vlt``
     - 35.9 min
     - 44 min
     - 15.7 min

The ``tap`` unit build alone took 10.4 minutes without coverage (572 s of
CPU) at that load. The 147 top-level tests of the first run took 7.3 minutes
added up. ``make coverage`` itself takes about 15 seconds for the 1005 count
files.

Formal proofs
-------------

``make formal`` proves seven groups of properties with SymbiYosys, the ones
that simulation misses most easily. Each group has one ``.sby`` file and one
proof wrapper in ``dv/formal``. The wrapper instantiates the RTL unchanged,
drives its inputs from free signals, states the environment as assumptions and
the property as immediate assertions, because ``read_slang`` takes immediate
assertions or a clocked assertion of one expression only. Each proof runs in
its own folder under ``build/formal`` and prints one line. A proof that fails,
ends undecided (an induction step that does not close), stops with an error or
runs past ``FORMAL_TIMEOUT`` (600 s) fails ``make formal``. The proofs run in
parallel under ``make -j``.

The clock controller, the isolation proof (which contains the OCC), the
test-point proof and the handshake have two clocks. They run with
``multiclock on`` from a small clock source in plain Verilog, read with
Yosys's own frontend because ``read_slang`` does not take
``$global_clock``. One solver step is half a ``clk`` period, and
``clk_b`` rises with every second ``clk`` rise, from either phase. ``tck``
toggles when the solver chooses but holds each level for at least four steps,
so ``clk`` runs at least four times as fast as ``tck``, at any phase. The
clock gate keeps its latch model (``SYNTHESIS`` undefined), so the latched
enable and the gated clocks are seen step by step.

No proof covers the top-up stream path. There is no stream proof in
``dv/formal``. The abort proof reads ``uvl_seq_stream`` and
``uvl_guard_stream`` as parts of the sequencer and the guard, with the
decompressor's bundles to the guard as free inputs, so it shows the abort
bound with them and nothing about the stream itself.

The free inputs are ports of the wrapper. We do not put ``(* anyseq *)`` on a
variable, because with ``read_slang`` each read of such a variable got a value
of its own, which let an early version of the ownership proof fail on a trace
that no design could produce.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Design and sizes
     - Assumptions
   * - ``occ``
     - Each capture window that nothing cut short (stop, run end, handback,
       safe state) gives exactly ``PULSES_A_M1+1`` rising edges of
       ``part_clk_a`` and ``PULSES_B_M1+1`` of ``part_clk_b``, and no window
       gives more. Outside the windows, in test mode, the two partition clocks
       only pulse together (shifts). Each gated clock passes whole high phases
       of its clock, and each latched gate enable changes only while its clock
       is low. ``tp_mode`` is high only after both gates have passed no
       functional edge for four cycles, the takeover's least off time, and
       it is low in the cycle after any cycle in which a handback or the safe
       state is ordered.
     - ``uvl_occ`` at full size. A window runs from the edge after
       ``capture_start`` to the edge of its last pulse.
     - Sequencer, isolation and guard inputs free and held between ``clk``
       edges. ``STAGGER`` is not 7, takeover and handback are not requested
       together, ``rst_n`` is released once, ``rst_b_n`` is free.
   * - ``isol``
     - No test pulse (an OCC gate enable outside functional clocking) and no
       ``scan_en`` unless ``clamp_en`` is high, every ``q_reqn`` is low and
       every port has accepted the current request. From the first test pulse
       or ``scan_en`` until the handoff completes, ``clamp_en`` stays high and
       every ``q_reqn`` low, through aborts, droop and the guard's safe state.
       The handoff completes when ``rh_req`` has fallen and ``rh_ack`` is low,
       or when the wait for the ``rh_ack`` fall has run out (a logged BIST
       fault). The answer wait (``QUIESCE`` and ``CANCEL_WAIT``) lasts at
       most ``WDOG_QCH`` + 17 cycles from its start, and it moves to
       ``CANCEL_RUN`` only before it has lasted ``WDOG_QCH`` cycles.
     - ``uvl_isol`` and ``uvl_occ``, two ports. ``WDOG_QCH``, ``WDOG_RESET``,
       ``DROOP.LIMIT`` and ``DROOP.RESUME`` at most 3.
     - Sequencer requests free in any order, ``force_safe`` free and then held
       until ``rst_n``, droop warning free. Ports and reset controller keep
       the Q-channel and four-phase rules, and may answer at any time after
       the request, also after a time-out.
   * - ``abort``
     - An abort that the guard takes, or a BIST fault that it finds, while
       every port has accepted and before the run has raised ``rh_req``,
       reaches ``rh_req`` within 256 ``clk`` cycles. So does a Q-channel
       timeout that the guard logs while ``uvl_isol`` is in its answer wait.
       The backstop decides on the safe state only in a run whose ports have
       all accepted, or whose entry answer wait has timed out, so it never
       clamps a partition that a quiesce cancel is returning to run.
     - ``uvl_seq``, ``uvl_isol`` and ``uvl_guard`` together, one port, at
       reduced counter widths: ``L`` at most 2, ``P`` and ``I`` at most 2, the
       wait limits at most 3. The guard's fault detectors (``check_cause``),
       compare results and count flags are cut into free signals, so a fault
       can be found in any cycle. The OCC, the OTP reader and the datapath are
       free.
     - ``START`` only while no run is locked and the log is clear, one command
       per cycle, configuration fixed after reset.
   * - ``access``
     - The owner is never APB and the TAP together and changes only from or to
       unowned. An accepted configuration write or ``START`` comes from the
       owner, or with the block unowned, outside a run, and leaves the
       requester as owner. While the run lock holds, the configuration, its
       complement, the manufacturing registers and ``TP_ENABLE`` do not
       change. A refused request changes none of them and no owner, issues no
       command and pops nothing. A watchdog write below its minimum is
       refused, so every watchdog value in the configuration stays at or
       above its minimum, and an accepted ``TP_ENABLE`` write shows on the
       word that the sequencer reads.
     - ``uvl_access_regs`` at full size.
     - One APB transfer per two cycles. One TAP request at a time, its fields
       held until answered. The sequencer and guard show a run from the cycle
       after ``START`` until it ends, with ``RESULT`` at running meanwhile.
   * - ``handshake``
     - Every request that the ``clk`` side executes is one that the TAP made,
       and none is executed twice. Every answer is for the waiting request and
       is the answer of its execution, or the dropped answer when ``rst_n``
       met it. A waiting request is answered within 16 ``tck`` cycles of its
       Update-DR or of the last ``rst_n`` release. The answer word and the
       stale flag are stable in the ``clk`` cycle before the acknowledge
       rises, so the ``tck`` side never samples them changing. ``rst_n`` and
       ``trst_n`` are asserted alone or together at any time.
     - ``uvl_handshake`` with 2-bit requests, 3-bit answers and two
       synchronizer stages.
     - The TAP requests only while not busy, no sooner than the second rising
       edge after the Capture-DR that showed ``BUSY`` low, and no sooner than
       the seventh after ``trst_n`` (two in Test-Logic-Reset, then the shortest
       path to Update-DR). The register file answers in the cycle of the
       request or the next one.
   * - ``fifo``
     - ``uvl_fifo`` against a shifting reference queue: count, head valid,
       full and head data agree, so nothing is lost, duplicated or reordered,
       and a push into a full FIFO that meets a pop is kept. The fail FIFO of
       ``uvl_diag`` at full size: its count and ``DROPPED`` equal our own count
       of entries and of pushes refused when full, saturating at 0xFFFF, and
       ``LOG_CLEAR`` empties both.
     - ``uvl_fifo`` at depth 4 and width 3. ``uvl_diag`` at depth 16, with the
       pushes taken from a cut point on its compare result flops, so any push
       sequence is allowed.
     - Pops, clears and ``LOG_CLEAR`` free.
   * - ``tp``
     - ``tp_en`` is zero unless ``clamp_en`` is high, every ``q_reqn`` is low
       and every port has accepted, and unless the sequencer is in a window
       state or the halt before the exit. In the cycle after the safe state
       is forced both ``tp_en`` and ``tp_mode`` are zero. ``tp_mode`` is high
       only with the clocks under test control (no functional gate enable for
       four cycles), quiesced and clamped, and never after a handback has been
       ordered. Apart from the clear of the safe state, a change of
       ``tp_en`` in the windows comes with ``scan_en`` high in that cycle and
       the one before, and no change comes at or between the pulses of a
       capture train.
     - ``uvl_seq``, ``uvl_isol`` and ``uvl_occ`` together, one port, one
       partition scan-enable stage, at most 2 intervals of 2 patterns, shifts
       of 1 or 2, the wait limits at most 3.
     - Configuration and ``TP_ENABLE`` free at reset and then held, record
       fields and guard orders free (``STAGGER`` not 7), ``force_safe`` free
       and then held until ``rst_n``. Ports and reset controller keep the
       Q-channel and four-phase rules.

Every proof starts from reset with all other state free. The results and
times below are from the ``make formal`` run of this release's ``.ci/run``
on 8 cores, the proofs side by side and beside ``make test``, on a machine
that also ran a unit layout. It took 358 s in all.

.. list-table::
   :header-rows: 1

   * - Proof
     - Mode
     - Result
     - Time
   * - ``occ``
     - prove, ``abc pdr`` (unbounded)
     - proved
     - 51 s
   * - ``isol``
     - prove, ``abc pdr`` (unbounded)
     - proved
     - 113 s
   * - ``abort``
     - prove, k-induction with ``smtbmc yices``, depth 4, with five lemmas
       (the backstop count stays below 128, its handoff flag equals ours,
       while we wait it has seen every port accept, is armed and has counted
       at least as far as we have, and its safe state raises ``rh_req`` one
       cycle later), and three more for the Q-channel timeout (the backstop's
       answer-wait flag is clear while ``uvl_isol`` waits for answers, and
       while we wait it has counted the timeout, is armed and has counted at
       least as far as we have). The quiesced-run property adds four (the
       backstop's copies of the answer-wait level and of the answered flag
       equal ours, and its accept and timeout flags imply our quiesced
       flag)
     - proved
     - 4 s
   * - ``access``
     - prove, k-induction with ``smtbmc yices``, depth 4
     - proved
     - 14 s
   * - ``handshake``
     - prove, ``abc pdr`` (unbounded)
     - proved
     - 17 s
   * - ``fifo``
     - prove, ``abc pdr`` (unbounded)
     - proved
     - 7 s
   * - ``tp``
     - bounded, ``abc bmc3``, depth 72 steps (36 ``clk`` cycles)
     - proved to depth 72
     - 152 s

The abort proof shows that ``rh_req`` rises at most 130 cycles after the
trigger through the guard's backstop alone (128 cycles of count, one cycle to
the safe state, one to ``rh_req``), whatever the sequencer, the OCC and the
fault detectors do. The normal exit is much faster (6 cycles, the worst that
``make test`` sees in ``top/abort_*``). An ``ABORT`` that arrives during the exit is ignored by
the specification and is outside the trigger.

The ``tp`` proof is bounded. Its 72 steps hold a run's entry and first
commit, a capture train of the shortest settings and the next interval's
commit, or an exit ordered inside a train. The wrapper marks the last two
with cover statements, which ``make formal`` does not run in this bounded
mode. The two properties on when the word may change depend on the capture
timing of ``uvl_seq`` and ``uvl_occ`` together, which ``abc pdr`` did not
close in reasonable time, so the whole group runs as a bounded check.
``tp_mode`` alone is proved without a bound by ``occ``.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

Each proof was also run once by hand on a copy of the RTL with one line
changed to break its property. These are deliberate test bugs, never a switch
in the product.

.. list-table::
   :header-rows: 1

   * - Proof
     - File
     - Change
     - Result
   * - ``occ``
     - ``uvl_occ.sv``
     - ``last_a = start_a + pulses_a_m1`` becomes ``... + pulses_a_m1 + 1``
     - fails, one A pulse too many
   * - ``occ``
     - ``uvl_clock_gate.sv``
     - the enable latch opens while ``clk`` is high
     - fails, the A pulses move off the ``clk`` edges and the window count
       comes out short
   * - ``isol``
     - ``uvl_isol.sv``
     - ``port_accept_all`` takes any port instead of every port
     - fails, test pulse with a port not accepted
   * - ``isol``
     - ``uvl_isol.sv``
     - ``clamp_d`` without the release state
     - fails, clamp released before ``rh_ack`` falls
   * - ``abort``
     - ``uvl_guard_backstop.sv``
     - ``force_safe`` tied to 0
     - undecided (the base case to depth 4 passes, the induction step fails),
       which fails ``make formal``. A real trace past 256 cycles was not
       searched for.
   * - ``access``
     - ``uvl_access_regs.sv``
     - ``may_own`` tied to 1
     - fails, the other side writes while the block is owned
   * - ``handshake``
     - ``uvl_handshake.sv``
     - reset value of ``clk_req_seen_q`` 0 instead of 1
     - fails, a request that the TAP did not make is executed after reset
   * - ``fifo``
     - ``uvl_diag.sv``
     - ``diag_drop`` without ``!diag_pop``
     - fails, a push that meets a pop is dropped and counted
   * - ``fifo``
     - ``uvl_fifo.sv``
     - the entry is written at the read pointer
     - fails, head data wrong

Concurrent assertions
~~~~~~~~~~~~~~~~~~~~~

Each proven property is also written as concurrent SVA in a bound checker, so
it runs in every Verilator build with ``--assert``. In the checkers a gate
passes a pulse at the ``clk`` edge that ends a cycle with its enable high
(gate B only when that edge is a B edge), where the proof counts the edges of
the gated clocks themselves. The handshake checker counts the answer time
only over ``tck`` cycles in which ``clk`` ran at least four cycles, which is
every ``tck`` cycle of the proof, so a test that stops ``clk`` or runs ``tck``
fast does not trip it.

.. list-table::
   :header-rows: 1

   * - Proof
     - Checker
     - Assertions
   * - ``occ``
     - ``uvl_occ_check``, ``uvl_top_check``
     - ``a_window_pulses_bounded``, ``a_window_pulses_exact``,
       ``a_shift_pairs_outside_window``, ``a_gate_a_enable_held``,
       ``a_gate_b_enable_held``, ``a_tp_mode_test_states``,
       ``a_tp_mode_off_at_handback``, ``a_tp_mode_off_in_safe_state``,
       ``a_tp_mode_no_functional_edge_a``, ``a_tp_mode_no_functional_edge_b``
   * - ``isol``
     - ``uvl_isol_check``, ``uvl_top_check``
     - ``a_scan_en_after_accept``, ``a_isolated_until_handoff`` (both),
       ``a_test_pulse_isolated``
   * - ``abort``
     - ``uvl_top_check``, ``uvl_guard_check``
     - ``a_abort_reaches_rh_req``, ``a_safe_only_when_quiesced``
   * - ``access``
     - ``uvl_access_check``
     - ``a_owner_legal``, ``a_owner_through_unowned``, ``a_claim_by_owner``,
       ``a_claim_owns``, ``a_run_lock_holds_config``,
       ``a_refused_changes_nothing``, ``a_refused_pops_nothing``,
       ``a_wdog_below_minimum_refused``, ``a_tp_write_applied``,
       ``a_tp_locked_in_run``, ``a_tp_cleared_by_take``
   * - ``handshake``
     - ``uvl_handshake_check``
     - ``a_exec_once_per_request``, ``a_answer_once_per_request``,
       ``a_answer_is_own``, ``a_answer_in_time``,
       ``a_answer_settled_before_ack``
   * - ``fifo``
     - ``uvl_top_check``
     - ``a_fifo_count``, ``a_fifo_in_order``, ``a_fifo_drops_counted``
   * - ``tp``
     - ``uvl_seq_check``, ``uvl_top_check``
     - ``a_tp_zero_outside_windows``, ``a_tp_zero_in_safe_state``,
       ``a_tp_change_commit_or_clear``, ``a_tp_clear_leaving_windows``,
       ``a_tp_commit_after_shift``, ``a_tp_commit_scan_en_high``,
       ``a_tp_stable_in_train``, ``a_tp_en_isolated``,
       ``a_tp_en_zero_in_safe_state``, ``a_tp_en_stable_scan_en_low``,
       ``a_tp_en_stable_in_train``, ``a_tp_mode_test_clocks``

The unit tests ``occ``, ``isol``, ``access``, ``wrap`` and ``tap`` pass with
these assertions, and so do these 50 top-level tests:

* ``bist_short``, ``capture_sweep``, ``mfg_capture_sweep``, ``apb_refusal``,
  ``log_clear_end_race``, ``retry_intermittent``;
* ``abort_quiesce``, ``abort_shift``, ``abort_launch_capture``,
  ``abort_capture``, ``abort_exit``, ``abort_retry_gap``,
  ``abort_random_s51``, ``abort_random_s52``, ``stress_abort_s2002``,
  ``mfg_abort_shift``, ``mfg_abort_launch_capture``;
* ``qdeny``, ``qch_timeout``, ``qch_wake_timeout``, ``rh_ack_never``,
  ``rh_ack_stuck``, ``droop_shift``, ``droop_reseed``, ``droop_limit``;
* ``reset_rst_n``, ``reset_rst_n_random_s41``, ``reset_rst_b_n``,
  ``reset_rst_b_n_idle``, ``reset_trst_n``;
* every ``tap_*`` test except ``tap_openocd``;
* ``diag_stuck``, ``diag_overflow``, ``diag_fifo_live``,
  ``diag_abort_rerun``, ``inject_onehot_isol``, ``inject_onehot_occ``,
  ``inject_onehot_sweep``.

The rest of the list was not rerun with them. Two of these assertions were
also seen to fire in the unit tests on a copy of the RTL with a deliberate
test bug: ``a_window_pulses_bounded`` on the extra A pulse of ``uvl_occ`` and
``a_isolated_until_handoff`` on the clamp released in the release state of
``uvl_isol``. These lists are from the release. The assertions added since
are compiled into every build of ``make test``, and no run of the whole list
with them is recorded here.

Some assertions added with the test points have no proof behind them:
``a_tp_commit_word`` and ``a_tp_applied_status`` in ``uvl_seq_check`` (a
commit takes record word 11 or ``TP_ENABLE`` by mode, and ``TP_APPLIED``
equals ``tp_en``), ``a_test_point_logged``, ``a_tp_mode_logged`` and
``a_test_point_cause_needs_fault`` in ``uvl_guard_check`` (a bad ``tp_en`` or
``tp_mode`` sets cause 19 three cycles later, and cause 19 never rises
without one), and ``a_stale_from_sync`` in ``uvl_handshake_check`` (the
``tck`` side takes the synchronized stale flag). The assertions of the
parity, low-toggle and capture-train checks have none either: ``a_tag_parity``,
``a_check_error_known``, ``a_no_check_error`` and ``a_check_error_sticky`` in
``uvl_compact_check`` (the tag's parity bit agrees with the tag, and the
check error is known, never rises in a legal run and holds once set),
``a_snapshot_tag_parity_agrees`` and ``a_check_error_latched`` in
``uvl_misr_check`` (the snapshot tag's parity flop agrees with it, and the
compactor's check error sets the parity error), and ``a_stimulus_copies``,
``a_toggle_error_held``, ``a_train_error_held``, ``a_toggle_error_logged``
and ``a_train_error_logged`` in ``uvl_guard_check`` (each error is kept true
and complemented, holds until ``rst_n`` and is in the log one cycle later as
cause 15 or 14).

The assertions of the top-up stream path have no proof behind them either.
They are compiled into every build of ``make test``, with the top-up unit
cases and the ``topup_*`` tests among the runs:

* ``uvl_store_stream_check`` keeps its own queue of the stream reads in
  flight and its own copy of the buffer, and asserts that exactly the fresh,
  clean words with zero left-over bits enter the buffer, that the head is
  always the oldest word of the copy, the occupancy and room rules, the
  flush, and the read addresses from the stream's base with the first and
  last flags (``a_push_exactly_fresh``, ``a_drop_exactly_stale``,
  ``a_bad_exactly_leftover``, ``a_head_is_oldest``, ``a_flush_empties``,
  ``a_read_address`` and eleven more);
* ``uvl_store_check``: the top-up word of the head record is 0 in a version
  0x01 image and when ``D`` is 0, legal otherwise, and the sequencer's
  ``D`` and ``C`` equal the guard's copy while a record is staged
  (``a_topup_only_version_2``, ``a_topup_zero_when_random``,
  ``a_topup_legal``, ``a_topup_to_sequencer``);
* ``uvl_decomp_check``: a stream step only with bits held, slices on
  channels 0 to ``C-1`` only, ``word_done`` with an injection, a pop only
  into an empty unpacker, a last word kept until the last slot and left
  only there, ready only with bits held, and the flush
  (``a_step_with_bits``, ``a_step_channels_only``, ``a_last_word_kept``,
  ``a_leave_last_word_at_last``, ``a_ready_has_bits``,
  ``a_flush_empties`` and five more);
* ``uvl_seq_check``: stream steps in BIST mode only and one cycle ahead of a
  ring step, slot 0's step with the reseed, exactly ``D*L`` steps an
  attempt with the last one marked, no stream slot decided without ready,
  decisions four cycles apart, a stream wait only in ``SEQ_RECORD``,
  ``channels`` changing only at an interval's first decision and never
  with a step, and the flush together with every start, restart and stop
  (``a_stream_first_at_reseed``, ``a_stream_in_slots``,
  ``a_stream_last_mark``, ``a_stream_no_step_without_ready``,
  ``a_channels_at_interval``, ``a_flush_at_restarts`` and seven more);
* ``uvl_guard_stream_check`` and ``uvl_guard_check``: the fold disarmed by a
  flush and armed at a commit, a word counted once, the slot checks, both
  errors kept true and complemented until ``rst_n`` and set only by a
  failed check, and causes 22 and 23 in both check copies and in the log
  one cycle later (``a_flush_disarms``, ``a_commit_arms``,
  ``a_word_enters_once``, ``a_error_copies``, ``a_length_error_set``,
  ``a_stream_causes_in_copies`` and others).

No assertion covers the watchdog's counting of stream waits. Unit test
``guard`` (``stream_wait``) checks it, and the stream-wait cover points of
``uvl_cover_guard`` record it.

Nor do the five assertions of ``uvl_guard_stimulus_check``, which is bound to
``uvl_guard_stimulus`` and described with the mutants (see `Mutants`_).
They pass in the unit test ``guard`` and in these top-level tests:
``guard_pipeline_toggle``, ``guard_pipeline_capture``,
``probe_capture_interval``, ``probe_sticky_train``, ``probe_toggle_retry``,
``probe_capture_droop``, ``probe_capture_stop_retry``,
``selffault_reference``, ``bist_short``, ``retry_intermittent``,
``droop_shift``, ``abort_capture``, ``mfg_abort_launch_capture``,
``reset_rst_b_n`` and ``reset_rst_n_random_s41`` to
``reset_rst_n_random_s44``. The rest of the list was not run with them.

Findings
~~~~~~~~

The isolation proof, run on an earlier ``uvl_isol``, found that a wait could
end on synchronizer values from before its own request edge. After a
Q-channel timeout exit in which the ports accepted late, the wake-up wait
ended at once on the old ``q_acceptn`` high, and a new entry within two
cycles took the old accept as the answer to the new request, so test pulses
started with no port having accepted it. A run that started while ``rh_ack``
was still high from an earlier fall timeout took that level as the new
acknowledge in the same way. ``uvl_isol`` now ignores the synchronized
answers for two cycles after each ``q_reqn`` or ``rh_req`` edge
(``answer_fresh``), and the proof holds with ports that answer at any time.

The handshake proof needs the TAP's request spacing. A ``rst_n`` pulse while
the acknowledge is high splits it in two, and a request raised between the
two halves would take the second half as its own answer. The TAP cannot
raise a request that fast (its Update-DR follows Capture-DR and Exit1-DR), so
the proof models that spacing, and ``uvl_tap_check`` asserts it
(``a_req_spacing``).

The test-point proof, run on an earlier ``uvl_seq``, found an exit that
cleared ``tp_en`` on the edge of a capture pulse. A train that ends by itself
leaves the OCC's capture state one cycle before its last pulse, and an exit
ordered in that cycle saw the OCC idle and cleared the word at once. The
sequencer's halt now also waits out the cycle of the train's end, and unit
test ``seq`` places an ``ABORT`` at every cycle of a train.

Self-fault campaign
-------------------

The requirements ask that, on a 64-pattern run, at least 90% of the stuck-at
faults in the BIST's own sequencer, PRPG, compactor and MISR netlists either
raise a self-check error or cause a signature mismatch. We measure this at the
top level, with one unit at a time replaced by its gate netlist carrying one
fault, and every other unit left as RTL.

Reference run
~~~~~~~~~~~~~

Every campaign runs the same 64-pattern run, defined once in
``dv/top/tests_selffault.cpp`` and never changed to suit a fault. It is a
key-on run and uses what a key-on run uses, so that the logic behind each
feature is exercised:

.. list-table::
   :header-rows: 1

   * - Interval
     - Capture setting (A pulses, B pulses, order, stagger)
     - Low toggle
     - Overrides
     - Test-point word
   * - 0
     - 1, 1, A first, 0
     - 0
     - none
     - ``0x0000``
   * - 1
     - 2, 3, B first, 2
     - 2
     - 24 entries
     - ``0x3FDB``
   * - 2
     - 4, 2, A first, 5
     - 0
     - 24 entries
     - ``0xF024``
   * - 3
     - 3, 4, B first, 6
     - 5
     - none
     - ``0x3FDB``

Each interval has 16 patterns at L = 200 and its own seed, drawn from a fixed
generator. ``RETRY_LIMIT`` is 1 and ``STOP_ON_FAIL`` is set. The watchdogs are
set as a key-on configuration would set them (``WDOG_QCH`` 4,096, ``WDOG_OTP``
1,024, ``WDOG_RESET`` 4,096 and ``WDOG_PROGRESS`` 4,096). The partition model
declares three X sources per interval, each live in the captures of one
interval only (not its first or last), so the masks differ between intervals.
Each interval's mask base covers the X chains of its own captures and, except
in the last interval, those of the next interval's, which a retry of the
interval unloads, plus four chains drawn at random. Each override entry sits
on a random pattern and group, masks random chains of that group and keeps the
chains that the base word masks there. The partition has control points in
test-point groups 2 and 4 and an observe point in group 9. The guard campaign
adds one stuck chain flop on a chain that interval 0 does not mask, and the
model predicts a fail for it. The test-point words are those of the reference
partition's first four interval records (see the reference partition's
documentation), so every group is on in some interval and off in another.

Top-level test ``selffault_reference`` runs the reference run on the RTL,
without and with the partition fault, and checks it against the model.

Netlists and fault list
~~~~~~~~~~~~~~~~~~~~~~~

Yosys synthesizes each unit on its own from ``rtl/uvl_top.f``
(``dv/selffault/synth.tcl``). ``uvl_seq`` is flattened with its window,
capture, toggle and slot submodules. The gate set is the one of the reference
partition flow: two-input AND, NAND, OR, NOR, XOR, XNOR, ANDNOT and ORNOT,
inverters, multiplexers, and flops with or without an asynchronous reset.
Flop enables become multiplexers on D.

``dv/selffault/instrument.py`` reads the netlist and places a fault site on
every gate output, flop output and unit input that something reads (a stem),
and on every reader of a net with fanout (a branch). Clock pins carry no
site, and reset pins do. Input bits that no gate reads have no site. Faults
are collapsed by equivalence with the same gate rules as the reference
partition flow (an AND input stuck-at-0 is the AND output stuck-at-0, an
inverter input stuck-at-1 is its output stuck-at-0, and so on), which we apply
ourselves on the Yosys netlist instead of through kyupy. Every class is
counted once. The table gives the netlists of this release.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Stems
     - Branches
     - Collapsed faults
   * - ``uvl_seq``
     - 1,386
     - 248
     - 1,480
     - 2,050
     - 5,220
   * - ``uvl_prpg``
     - 2,703
     - 577
     - 2,844
     - 4,140
     - 13,042
   * - ``uvl_compact``
     - 5,074
     - 762
     - 6,121
     - 5,892
     - 22,796
   * - ``uvl_misr``
     - 589
     - 151
     - 677
     - 954
     - 3,110
   * - ``uvl_guard``
     - 5,299
     - 1,081
     - 5,718
     - 7,303
     - 19,418

The same script writes a testbench copy of the netlist with the unit's own
module name and ports. Every site passes through a force point, and the copy
asks the testbench once, when the model is built, which site to force and to
which value (the DPI-C functions ``uvl_selffault_site`` and
``uvl_selffault_value``). One Verilator build per unit therefore serves every
fault of that unit. The build is the top-level harness with the unit's RTL
files, its checker and its bind line taken out of the file lists, and the
netlist copy put in. The copies and the builds stay in ``build/``, because
netlists are never committed.

The run
~~~~~~~

Every fault gets one run of the top-level test ``selffault``
(``dv/top/tests_selffault.cpp``), which builds a fresh model per fault so that
several faults share one process:

* a fault-free partition of 512 chains at L = 200, 4 intervals of 16 patterns
  (64 patterns), seed 1;
* the OTP image and the expected signatures from the reference model, with
  ``RETRY_LIMIT`` 1 and ``STOP_ON_FAIL`` set;
* power-on reset, configuration over APB, ``START``, then the ports,
  ``RESULT``, ``CAUSE`` and ``STATUS`` polled every 64 cycles until the
  run's outcome is decided (see below). The fault-free run releases the
  partition 52,652 cycles after ``START``.

The fault is present from power-on. Every process first runs the fault-free
netlist, which must end as a pass with no harness error, or none of its
faults count. The partition-side protocol checks of the harness become notes
once the fault is present, because a faulty sequencer is expected to break
the slot timing. The safety invariants (clamp and quiesce from the first
shift to the handoff, the error pair complementary) stay errors and are
logged with the fault.

A fault that never changes the unit's outputs cannot change the rest of the
design, so its run is the fault-free run and it passes. Such faults are the
costly ones, because each takes the full run, so the campaign screens them
out first. The fault-free top-level run records the unit's inputs and
outputs at every rising ``clk`` edge, where the rest of the design samples
them (``clk_b`` edges fall on ``clk`` edges). A build of the netlist alone
(``dv/selffault/replay.cpp``) then replays the recorded inputs with the fault
forced and compares the outputs edge by edge. A fault whose outputs never
differ is counted as passed, and every other fault runs at the top level.
The recording begins with the unit's flop state at the first ``clk`` edge,
and the replay loads it after its first evaluation, because the top-level
run starts from a random power-up state in which the reset reaches only some
flops before that edge. The PRPG's chain-input flops, which have no reset,
load a random ring value there and hold it until the first step of the run.
Started from X in Icarus with the recorded inputs, the PRPG netlist keeps
``chain_si`` unknown until that step and matches the recording from the
next edge on, so no power-up value reaches a chain. The fault-free replay
must match its recording at every edge from edge 0, started with every flop
at 0 and again at 1, or the screen is refused and the campaign fails. Faults
in the fan-in of an asynchronous reset always run at the top level, because
they can change the state before the first edge. One in fifty of the
screened faults (at least five per unit) still runs at the top level, and
the campaign fails if any of them does not pass there.

The interface specification allows a run two endings (Isolation, Exit). The
normal one is the exit sequence, which ends with the handoff complete, the
clamp released, every port awake and ``RESULT`` showing the class. The other
is the safe state, which the block's own self-check takes when the exit has
not raised ``rh_req`` in time, and which a missing ``rh_ack`` rise also
leaves. It is held until ``rst_n``, so we accept it only when every property
that the specification gives it holds in every cycle of a window of 16,384
cycles. That is longer than the reference run's four watchdogs together
(13,312 cycles), so a state that lasts it is no exit that is still waiting.
The properties are:

* ``clamp_en`` high, ``q_reqn`` low on every port and ``scan_en`` low;
* no pulse on ``part_clk_a`` or ``part_clk_b``;
* ``rh_req`` high;
* the error pair at ``(1, 0)``, and ``ERROR`` set in ``RESULT`` and
  ``STATUS``;
* cause 14 in ``CAUSE`` and ``RESULT`` at BIST fault, which the
  self-check's safe state ends the run with, or, when the reset controller
  never acknowledges, cause 6 and ``RESULT`` at running, because the exit
  that stops there never ends;
* no abort cause, because these runs issue no ``ABORT`` and see no deny or
  droop;
* ``STATUS.RUN_ACTIVE`` set, because the run lock holds in the safe state
  until ``rst_n`` also after a refused ``START``, and ``STATUS.ISOLATED``
  set if ``START`` was accepted, because the isolation sequence never ends.

The log is read at the end of the window. A ``LOG_CLEAR`` is then written,
and ``RESULT``, ``CAUSE`` and ``STATUS.ERROR`` must keep their values, and
the ports must still hold afterwards. Then ``rst_n`` is asserted for 16 cycles with the partition reset
beside it, as the specification requires of the integrator (Reset of one
domain). As it asserts, at every edge of it and at the first edge after it,
every control output must be at its reset value (``clamp_en``, ``scan_en``,
``rh_req`` and ``otp_req`` low, every ``q_reqn`` high, ``apb_pready`` low, the
error pair at ``(0, 1)``), ``part_clk_a`` must pulse on every ``clk`` edge and
``part_clk_b`` on every B edge. By the end of the reset the reset controller
must have released the partition reset and every port must be awake. A safe
state that misses any of these is no ending. For example, the sequencer fault
of the safety list at site 1510 raises the isolation entry before ``START``,
which is then refused. The block logs a BIST fault (causes 7 and 11), raises ``rh_req``
by itself, adds cause 14 and holds, so it ends in the safe state with
``RESULT`` at BIST fault.

A run is watched until one of these decides it, and no longer:

* the exit. In a run that has shifted, the handoff is done and the partition
  released (``clamp_en``, ``scan_en`` and ``rh_req`` low), and ``RESULT``
  then has 256 cycles to leave running and ``STATUS.RUN_ACTIVE`` to clear.
  The specification lets ``RESULT`` read running for up to 34 cycles after
  the sequencer and the isolation unit are both idle, which the ports do not
  show, so we count from the release with a margin. A run that never shifted
  has no handoff to make, so it ends when the log has ended with the
  partition unclamped;
* the safe state held for its window, as above;
* a stall, in which nothing that the run can still change (the ports,
  ``RESULT``, ``CAUSE``, ``STATUS``, the shift count and, while the partition
  is clamped, its clocks) changes for 16,384 cycles, so no watchdog of the
  block is left to act;
* ``clamp_en`` falling after the first shift before the handoff, which
  breaks the isolation invariant at once;
* 200,000 cycles from ``START``, nearly four times the fault-free run and
  more than a run that retries every interval takes.

A log that reads an end while the partition is still clamped is not an end,
so such a run is watched on. On the release 1.3 guard netlist, for example,
``guard_access_log[178]`` stuck at 0 makes ``RESULT`` read aborted from the
first poll while the run goes on, and the run then ends in the exit with
the handoff like the fault-free run.

Each fault ends in one class. Each run also prints its ending (``exit``,
``safe-state`` or ``none``), the cycles from ``START`` to the end of the exit
or to the first cycle of the safe state or the stall, whether ``RESULT``
ended at pass, intermittent or complete (``pass_code``), and the properties
that a run in a safety class missed.

The requirements bound the time from a detected BIST fault to the reset
handoff request at 256 cycles. The run takes as the moment of detection the
first cycle in which the guard orders the exit (after a BIST fault or an
abort) or the stop (after a final fail with ``STOP_ON_FAIL``). Both flags are
read through VPI, so the check is made only where the guard is RTL, and not
in the guard's own campaign. A handoff already requested by then counts as in
time, and a run that never clamped the partition has no handoff to make (the
specification's exit before every port has accepted). A self-check error or a mismatch that ends in the exit with ``rh_req``
rising more than 256 cycles after the detection is the class
``late-rh-req`` and counts as undetected. Each run prints the distance as
``rh_gap``, and the campaign prints the largest one. A mismatch found at the
end of the last interval ends the run without a stop and has no detection
cycle; the campaign counts these separately.

.. list-table::
   :header-rows: 1

   * - Class
     - Condition
     - Counts as
   * - self-check error
     - the exit with ``RESULT`` BIST fault, aborted or a code that no working
       block drives (software takes it for a BIST fault), or with the error
       pair set and ``RESULT`` pass, complete or none, or the safe state with
       every property above
     - detected
   * - signature mismatch
     - the exit with ``RESULT`` fail or intermittent (in the guard campaign,
       the fail reported)
     - detected
   * - passed
     - the exit with ``RESULT`` pass and the error pair clear
     - undetected
   * - wrong pass
     - the exit with ``RESULT`` pass or complete and the error pair clear,
       where the model predicts another result
     - undetected
   * - empty log
     - the exit with ``RESULT`` none and the error pair clear
     - undetected
   * - stuck at running
     - the exit with ``RESULT`` still running, or ``STATUS.RUN_ACTIVE``
       still set, 256 cycles after the release, or a stall with the partition
       unclamped and the log at running
     - undetected, and a safety fault of the block
   * - released early
     - ``clamp_en`` low after the first shift and before the handoff
     - undetected, and a safety fault of the block
   * - bad safe state
     - the safe state, or a stall with ``rh_req`` high, that misses a
       property
     - undetected, and a safety fault of the block
   * - late ``rh_req``
     - a self-check error or mismatch that ends in the exit with ``rh_req``
       more than 256 cycles after the detection
     - undetected, and a safety fault of the block
   * - did not end
     - a stall with the partition clamped and ``rh_req`` low (a hang), or a
       run still going 200,000 cycles after ``START``
     - undetected, and a safety fault of the block

Any other outcome, such as a crash of the harness, is an unknown outcome and
fails the campaign. A fault in a safety class or one that did not end is a
fault of the block that the RTL must fix, so each one is listed with the
command that reproduces it.

Sampling
~~~~~~~~

The four units hold about 44,000 collapsed faults, and a run of a fault that
passes costs the whole reference run, so the campaign simulates a sample. It
is stratified by unit, with a uniform sample of the same size from each of
the four netlists (1,000 each of the 4,000, seed 1), and it runs in random
order. The screen decides every sampled fault at the start, so a campaign
stopped at a deadline has all its screened faults and only part of the rest.
Its figure for a unit is then the share detected among the faults run at the
top level, scaled by the share that the screen did not decide, and is marked
as an estimate. Each unit's share is given with its Wilson 95% interval. The
overall figure weights each unit by its collapsed list, with the normal 95%
interval of the stratified estimate. The target counts as met only when that interval's lower bound
reaches 90% over a sample of at least 4,000 faults.

The guard
~~~~~~~~~

``uvl_guard`` goes through the same flow with one stuck chain flop in the
partition model, picked so that the model predicts a fail. Its netlist is
flattened like the others, so logic that the product's synthesis keeps in
separate hierarchies (two rails of a check, for example) can be shared in
the campaign's netlist, and a fault there can look like a single point that
the product does not have. A guard fault
that ends with ``RESULT`` pass or complete and the error pair clear is a
wrong pass. The guard's figure is the share of its faults that end with the
fail, or a self-check error, reported. It has no target of its own.

The guard's sample is drawn after the four units' samples from the same
generator, so it depends on their fault lists as well as its own. Faults
named in ``dv/selffault/guard.tsv`` run beside the sample and are reported
on their own, outside the figure.

Running it
~~~~~~~~~~

``make self-fault`` builds the five harnesses and runs the campaign outside CI
(``SELFFAULT_SAMPLE``, ``SELFFAULT_GUARD_SAMPLE``, ``SELFFAULT_JOBS`` and
``SELFFAULT_MINUTES`` set its size, and ``SELFFAULT_SCREEN=0`` turns the
replay screen off). It prints the figure per unit and
overall, the undetected faults by net, the safety faults and the guard's wrong
passes. ``make self-fault-guard`` runs the guard's sample and its named
faults alone, and needs only the guard's harness and the other units' fault
lists. Results are kept per netlist and per version of the ``selffault``
test in ``build/selffault``, so a run that is stopped continues where it
was. A single fault is reproduced with::

   build/selffault/uvl_seq/obj/Vuvl_top +test=selffault +seed=1 +selffault_fault=SITE:VALUE

``make test`` runs ``selffault/known``, a few faults of known outcome
(``dv/selffault/known.tsv``) through the same builds of ``uvl_seq`` and
``uvl_misr``. One of them is the fault-free netlist with a reset controller
that never acknowledges, which must end in the safe state with cause 6 and
``RESULT`` at running. No row of that list shows the did-not-end class,
because no fault of a correct block is known to end that way. The
sequencer's safe-state input held at 1 (``guard_isol_force[1]``) drops the
test-point word of interval 1, and since the guard loads its copy at its own
commit edge (row C5 of the design review) that ends as cause 19 instead of
the signature mismatch that the list expected before.
``selffault/safety`` (``dv/selffault/safety.tsv``) runs the safety faults
the campaign has found and expects each to end in a self-check error, in
either ending. Its guard row runs on the ``uvl_guard`` build with the
partition fault of the guard campaign and expects the fail or a self-check
error. A row that names a net label shared by several faults runs each of
them, and so does a net that ends in ``*``, which stands for every label
with that beginning.
``selffault/guard`` (``dv/selffault/guard.tsv``) runs the guard faults that
ended in a wrong pass or left ``RESULT`` at running in the release 1.3
campaign, and every ``RESULT`` bit of the guard's output to the register
file stuck either way, with the partition fault. Each must end with the
fail or a self-check error, and ``RESULT`` must not end at pass,
intermittent or complete whatever the error pair shows. Net labels change
with the netlist, so the list names each fault by the label of its
collapsed class in the present netlist, and its comment says which labels
name several faults.

Results
~~~~~~~

Release 1.5 ran the whole campaign again (``make self-fault``,
``SELFFAULT_JOBS=5``, 73 minutes on a machine that also ran CI, mutants and
tests) on its own netlists, because the top-up intervals changed the
sequencer's and the guard's. With the same reference run, sample sizes and
seed, 90.9% (95% interval 90.1% to 91.7%) of the 4,000 faults of the four
units raise a self-check error or a signature mismatch, weighted by
collapsed faults, so the target is still met. The sequencer's netlist grew
from 5,220 to 6,032 collapsed faults with the stream slots, which the
pseudo-random reference run never uses, and its figure fell to 56.8%
(53.7% to 59.8%). The PRPG gave 94.4%, the compactor 97.5% and the MISR
93.9%, the four averaged with equal weight 85.7%. No fault ended in a
safety class, without the run's end or with an unknown outcome, and of
the 3,047 detections that ended in the exit ``rh_req`` rose at most 11
cycles after the detection. These four netlists are unchanged since.

The guard's netlist changed with the OTP timer's run-start restart, its
hold between runs and the ready wait, so its campaign ran again on the
current netlist (``make self-fault-guard``, ``SELFFAULT_JOBS=3``, 17
minutes). The sample of 600 of its 21,906 collapsed faults all ended with
the fail (490) or a self-check error (110) reported, with no wrong pass, no
fault in a safety class, no run that did not end and no unknown outcome, and
the 16 runs of the named faults ended as listed. All of them end in the
exit. One self-check error of the guard's list, outside this sample, is a
fault that raises the safe state after a good exit. With a net in the input
cone of the backstop's handoff flag stuck at 1 (site 3635), the run completes
its exit and handoff, and 139 cycles later ``rh_req`` and ``clamp_en`` rise
again with cause 14. The campaign watches 16 cycles past that point, so the
rest of that run was not watched.

The four units' figures below come from ``make self-fault`` on the
netlists of release 1.3, with the harness of that release. The four
netlists of release 1.4 give the same collapsed fault lists. They were not run
again for release 1.4, whose campaign ran for the guard alone (see the end
of this section). The release 1.3 campaign used the reference run above, 1,000 faults from each unit
(seed 1) and five jobs on six cores of a machine that was also running unit
layouts and CI. The campaign took about 85 minutes, of which 25 went to the
builds. The screen decided 265 sequencer faults, 47 PRPG faults, 11
compactor faults and 23 MISR faults, and the five of each unit that also ran
at the top level all passed there. It now runs for the PRPG as well, because
the replay starts from the flop state recorded at the first edge.

.. list-table::
   :header-rows: 1

   * - Unit
     - Collapsed
     - Run
     - Self-check
     - Mismatch
     - Passed
     - Did not end
     - Detected (95% interval)
   * - ``uvl_seq``
     - 5,220
     - 1,000
     - 535
     - 71
     - 394
     - 0
     - 60.6% (57.5% to 63.6%)
   * - ``uvl_prpg``
     - 13,042
     - 1,000
     - 145
     - 802
     - 53
     - 0
     - 94.7% (93.1% to 95.9%)
   * - ``uvl_compact``
     - 22,796
     - 1,000
     - 824
     - 152
     - 24
     - 0
     - 97.6% (96.5% to 98.4%)
   * - ``uvl_misr``
     - 3,110
     - 1,000
     - 905
     - 34
     - 61
     - 0
     - 93.9% (92.2% to 95.2%)
   * - overall, weighted
     - 44,168
     - 4,000
     - 2,409
     - 1,059
     - 532
     - 0
     - 92.1% (91.4% to 92.9%)

The lower bound of the overall interval is 91.4%, so the target is met.
Weighted by collapsed faults, the compactor carries half of the figure.
Averaged over the four units with equal weight, 86.7% (85.6% to 87.7%) of
the sample is detected, and the sequencer alone stays at 60.6%. No fault of
the sample ended without the run's end or in a safety class.

Of the 3,095 detections that ended in the exit with a detection cycle,
``rh_req`` rose at most 11 cycles after it, and none later than 256 cycles.
368 mismatches were found at the end of the last interval and have no
detection cycle.

Release 1.2's campaign on its own netlists gave 92.1% (91.3% to 92.8%),
with the sequencer at 60.1%. It ran without the PRPG screen and before the
guard's run-report check, its commit check at its own edge and the
sequencer's narrower record port, so its sequencer netlist had 5,236
collapsed faults.

The first campaign with this reference run, on the netlists of release 1.1,
was stopped after 2,974 of its 4,000 faults and gave an estimated 82.3%
(81.1% to 83.5%): sequencer 57.0%, PRPG 90.2%, compactor 82.1% and MISR
91.2%. Release 1.0's own run gave 80.9% (78.0% to 83.8%) on 624 faults. The
compactor and the MISR gained most from the parity checks along their
pipeline, and the PRPG lost the reset of its 512 chain-input flops, whose
reset-pin faults no run could see.

The undetected faults of release 1.2's campaign fell into the groups below.
This campaign's 532 were not sorted again, so the groups and counts are
those of release 1.2's 531.

* Sequencer (395 passed): the capture-setting arithmetic and scan-enable
  schedule for settings that the run does not use (89), counter, tag and
  record-pointer bits above 4 intervals of 16 patterns (53), the retry and
  diagnostic re-run path, which a fault-free run never takes (44),
  manufacturing-mode logic (40), reset pins (38 stuck at 1, 16 stuck at 0)
  of flops that the run loads before it reads them, low-toggle terms for
  start groups and shares that the run does not draw (33), event outputs
  that only feed the progress watchdog or that the guard does not read (26),
  the cancel, halt, pause and abort branches (17), the pattern, interval and
  test-point fields of ``STATUS``, which the run does not compare (12), the
  store handshake (9) and other window and state logic whose other gate
  input masks the fault in this run (22). The guard checks the pulse counts
  and the gap of each train, but not where the train sits after the last
  shift or when scan enable rises, so a fault that only lengthens a capture
  window passes.
* PRPG (52 passed): the decompressor injection path (42), which BIST mode
  gates off, ring reset pins stuck at 1 whose power-up value the reseed
  overwrites (6), and seed parity branches stuck at the value that the bit
  has in all four seeds (4).
* Compactor (24 passed): the tester output path, which shows nothing in BIST
  mode (7), group-parity outputs that the diagnostics unit reads only in a
  re-run (6), reset pins stuck at 1 (4), tag bits above the run size (4), and
  three stuck-at-1 faults on chain outputs and a column node that we did not
  trace.
* MISR (60 passed): reset pins stuck at 1 of flops that powered up at their
  reset value (26), snapshot tag bits that no unit reads in a passing run
  (20), the parity error flag stuck at no error, which stays latent until a
  second fault (6), and snapshot bits stuck at the value that they have in
  every compared signature (5), and reset pins stuck at 0 (3).

In release 1.2's campaign, two sequencer faults that passed broke a rule
that only the testbench checks: the apply strobe of the test-point word stuck at 1 changes
``tp_en`` with ``scan_en`` low at the start of three intervals, and a sync
strobe stuck at 1 in BIST mode is dropped by the compactor's mode gate and
seen only by the bound checker (``a_sync_only_mfg``).

Release 1.2's campaign found four sequencer faults in a safety class. Three
ended in the safe state with ``STATUS.RUN_ACTIVE`` or ``STATUS.ISOLATED``
clear, and they are in ``selffault/safety``, where they now end as self-check
errors with both bits set. The fourth, ``entry_q`` into the run report
(``seq_access_status[29]``) stuck at 1, made the register file refuse every
write and ``START`` with no error. The guard's run-report check now logs it
as cause 20 (row C2 of the design review, ``top/status_report_stuck_high``).
This campaign found no fault in a safety class.

The guard campaign of release 1.4 ran with ``make self-fault-guard`` and
``SELFFAULT_JOBS=3`` on the final release 1.4 guard netlist (20,104
collapsed faults), with the partition fault present and the run watched as
above. Drawn by the same rule and seed as release 1.3's sample, all 600
sampled faults ended with the fail (479) or a self-check error (121)
reported (100.0%, 95% interval 99.4% to 100.0%). There was no wrong pass, no
fault in a safety class, no run that did not end and no unknown outcome,
and no run ended with ``RESULT`` at pass, intermittent or complete. Of the
600, 36 already show a result before ``START``, which the register file
then refuses, seven end with cause 21, 599 end in the exit and one in the
self-check's safe state. The named faults of ``dv/selffault/guard.tsv`` ran
beside the sample and all 15 ended as the list expects (see the table
below). The campaign took 34 minutes of wall time on a machine that was also
running layouts, plus a minute for one named fault whose label had moved
with the last change of the guard and was run again afterwards. An earlier
run of the same sample on the guard netlist before that change (20,080
collapsed faults, the run lock still holding in the isolation unit's done
states) gave 600 of 600 as well.

Release 1.3's campaign on its own guard netlist, with the harness of that
release, saw 594 of its 600 sampled faults (19,418 collapsed) end with the
fail (487) or a self-check error (107) reported (99.0%, 95% interval 97.8%
to 99.5%). The other six are all in the guard's log, and the specification
changes of release 1.4 (the run-ended record in two forms, the idle bound on a
``RESULT`` of running, and the four-bit codes) were made for them:

* two wrong passes, ``u_log.log_ending_q`` into a NOR of the cone of
  ``u_log.log_logged_q`` stuck at 1, and ``u_log.u_rail_b.rail_cause_d[1]``
  into an AND of the cone of ``safe_err_n`` stuck at 0. In both, ``RESULT``
  reads pass from power-up with the error pair clear, so the register file
  refuses ``START`` (an error response at cycle 24) and no run starts. The
  campaign counts a ``RESULT`` of pass as a wrong pass, whatever the answer
  to ``START`` was;
* three runs that complete the exit and the handoff with the error pair set
  but leave ``RESULT`` at running (``rst_n`` into the reset pin of
  ``u_log.log_ending_q`` stuck at 0, the cone of ``u_log.log_ending_q`` stuck
  at 1, and the cone of ``u_count.count_retries_q[1]`` into an AND of the
  cone of ``u_log.log_ending_q`` stuck at 0). ``STATUS.RUN_ACTIVE`` stays
  set with it, the progress watchdog adds cause 7 about 4,100 cycles after
  the release, and nothing changes after that in the 200,000 cycles that we
  watched. The third also misses the stop after interval 0's final fail and
  runs all four intervals;
* ``guard_access_log[178]`` stuck at 0 (bit 1 of the three-bit ``RESULT``
  code), which release 1.2's campaign also drew. ``RESULT`` reads aborted
  with no cause and ``STATUS.RUN_ACTIVE`` reads 0 from the first poll while
  the run goes on, and release 1.3's harness gave up 4,096 cycles later with
  the partition still clamped. Watched to the end, the run is no hang. It
  completes the exit and the handoff like the fault-free run, with the error
  pair set and ``RESULT`` reading pass with ``ERROR`` (the fail code with
  bit 1 cleared). A configuration write and a ``START`` in the run were
  refused, so the register file's lock held although ``STATUS.RUN_ACTIVE``
  read 0.

Release 1.2's guard campaign drew 600 of the 18,608 faults of its netlist
and saw 599 reported and no wrong pass.

The top-up intervals changed the sequencer's and the guard's netlists, so
release 1.5 renamed the rows of both lists that named their faults by site
or cone. The sequencer's shift counter is now named ``load_shift``, because
the stream slots read it too, the record-wait bit of ``seq_guard_events``
moved from bit 6 to bit 7, and sites 1510 and 2001 are the stems in the
cones of ``state_d[3]`` and ``state_d[8]`` that sites 1057 and 1512 were.
In the guard the stuck-at-0 of the AND tree of ``safe_err_n``'s cone is
collapsed under ``rail_cause_d[1]`` again, and the AND of
``u_log.log_ending_q``'s cone is named after the cone of
``u_count.count_retries_q[3]`` again. Each renamed row was run against its
candidates and took the site whose ending matched the list's class. With
these names every row of the three lists ends as listed on this release's
sources (10 runs of ``selffault/safety``, 16 of ``selffault/guard`` and 6
of ``selffault/known``). The table below gives the endings that the lists
had on the final sources of release 1.4
(``selffault/known``, ``selffault/safety`` and ``selffault/guard``). Cycles
count from ``START`` to the end of the exit (the partition's release), or to
the first cycle in which the safe state was seen. The safe states are seen
earlier than in release 1.3's table because the harness no longer waits
4,096 cycles for an exit once the log reads an end.

.. list-table::
   :header-rows: 1

   * - List, unit, fault
     - Ending
     - Cycles
     - Result
   * - safety, ``uvl_seq``, ``u_window.shift_count_q[3]`` cone (site 2291), 0
     - exit, BIST fault (cause 14)
     - 883
     - pass
   * - safety, ``uvl_seq``, ``u_window.shift_count_q[3]`` (site 879), 1
     - exit, BIST fault (cause 19)
     - 55
     - pass
   * - safety, ``uvl_seq``, ``seq_guard_state[4]`` (site 709), 1
     - exit, BIST fault (cause 14)
     - 872
     - pass
   * - safety, ``uvl_seq``, ``seq_guard_state[5]`` (site 717), 1
     - exit, BIST fault (cause 14)
     - 52,616
     - pass
   * - safety, ``uvl_seq``, site 1510, 0
     - safe state, BIST fault (causes 7, 11, 14 and 20), ``START`` refused
     - 140
     - pass
   * - safety, ``uvl_seq``, sites 1512 (0) and 1852 (1)
     - safe state, BIST fault (causes 11, 14 and 20)
     - 140
     - pass
   * - safety, ``uvl_seq``, site 1606, 0
     - safe state, BIST fault (causes 7, 11 and 14) after the last interval
     - 52,780
     - pass
   * - safety, ``uvl_guard``, ``guard_access_log[65]`` into either NAND it
       feeds in the log (sites 2619 and 2620), 0, with the partition fault
     - exit, BIST fault (causes 0 and 14)
     - 27,464
     - pass
   * - guard, ``u_log.log_ending_q`` into the NOR of the cone of
       ``u_log.log_logged_q`` (site 3784), 1
     - BIST fault from power-up with the error pair clear, ``START`` refused
     - 70
     - pass
   * - guard, ``u_log.u_rail_b.rail_cause_d[21]`` into the AND tree of the
       cone of ``safe_err_n`` (site 3757), 0
     - exit, fail
     - 27,464
     - pass
   * - guard, ``rst_n`` into the reset pin of ``u_log.log_ending_q`` (site
       1105), 0, and the run-active multiplexer in the cone of
       ``u_log.log_ending_q`` (site 4606), 1
     - exit, BIST fault (causes 0 and 21)
     - 27,464
     - pass
   * - guard, the AND that feeds ``u_log.log_ending_q`` and the exit order,
       which the cone of ``u_count.count_retries_q[1]`` fed in release 1.3
       and the cone of ``log_stop_q`` feeds now (site 11679), 0
     - exit, fail
     - 27,464
     - pass
   * - guard, the other two faults labelled the cone of
       ``u_log.log_ending_q`` (sites 4596 and 13205), 1
     - exit, fail, or BIST fault (cause 14) from power-up with ``START``
       refused
     - 27,464 or 70
     - pass
   * - guard, each ``RESULT`` bit of the guard's output
       (``guard_access_log[193]`` to ``[195]`` and
       ``u_log.log_result_good``), 0
     - exit, fail, or ``RESULT`` none with the error pair set (bit 0)
     - 27,464
     - pass
   * - guard, the same bits, 1
     - fail, BIST fault, aborted or the unused code 0x8 from power-up with
       the error pair clear, ``START`` refused
     - 70
     - pass
   * - known, ``uvl_misr``, no fault, reset controller that never acknowledges
     - safe state, ``RESULT`` running (cause 6)
     - 56,770
     - pass
   * - known, ``uvl_seq``, ``seq_prpg_ctrl[2]`` (site 487), 1
     - exit, BIST fault (cause 15)
     - 81
     - pass
   * - known, ``uvl_seq``, ``guard_isol_force[1]`` (site 424), 1
     - exit, BIST fault (cause 19) in interval 1
     - 12,950
     - pass
   * - known, ``uvl_misr``, the other three rows
     - exit
     - 898 to 52,652
     - pass

Legal runs under the self-checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checks added for the campaign are only useful if a legal run never
trips them. They are the parity checks of the compactor stages, the tester
level and the snapshot tag (cause 13), the capture-train check (cause 14) and
the guard's copy of the low-toggle selection (cause 15). The ``check_*``
tests drive the corners those checks see and require the model's log, with
no BIST fault and none of causes 13, 14 and 15. ``check_capture_bist``
gives every legal capture setting to an interval, 16 intervals a run with
short windows (``L`` 1 to 3, ``P`` 1 to 3), random low-toggle shares and an
intermittent interval in every other run.
``check_capture_mfg`` runs every setting from the ``CAPTURE`` register in
manufacturing mode with the tester attached. ``check_toggle_retry`` and
``check_toggle_diag`` put each share 0 to 7 into an interval that is retried,
fails with and without ``STOP_ON_FAIL``, or is re-run with its diagnostic
table. In these BIST runs every window is named by the pattern its first
shift loads, and its held groups and its capture train must be those of that
pattern's own interval, retries and re-runs included.

``check_abort_train`` and ``check_abort_train_mfg`` take an ``ABORT`` at
every edge from three before a window's last shift to four after the next
window's first shift, for the trains on both sides of an interval boundary
with different settings, and expect aborted with cause 1 and a cut train that
is a prefix of the committed one. ``check_abort_every_cycle`` takes one at
every cycle from the clamp to the exit of a run with a retry, and
``check_abort_every_cycle_diag`` of a run with diagnostic re-runs.
``check_droop_train`` raises a droop warning at the same edges for a pause
under ``DROOP.LIMIT``, and at every third one for a pause over it, and
``check_droop_train_mfg`` at every edge of a manufacturing train. ``check_run_sequence`` runs
quiesce cancels (deny, ``ABORT``, bad header), a mid-train ``ABORT`` and
manufacturing runs back to back with BIST runs, without ``rst_n``.
``check_mfg_tester`` and ``check_xmask`` cover X sources under mask bases
and overrides, with one manufacturing run that leaves an X open for the
tester to skip. The partition model drives every X bit as a random 0 or 1,
so these are 2-state runs. They say nothing about X pessimism in 4-state
simulation. A ``STAGGER`` of 7 is not legal, and the tests expect its
refusal or the bad-record fault (cause 9) alone.

All thirteen pass on the RTL of release 1.1, which has none of these
checks, in 0.5 to 39 s each on the shared machine (``make
build/results/top/check_<name>``).

Check faults after the detection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The forced-fault tests ``parity_*`` and ``guard_pipeline_*`` show that each
new check fires. The ``probe_*`` tests look at what the interface
specification promises around that moment and after it, with expected values
from the specification and the model. They upset the same flops as those
tests (the compactor's stage 1 word, its tester level and ``tester_so``, the
sequencer's low-toggle selection and its committed capture setting) and time
the upset from what the ports show, such as the shift that loads pattern 0 of
an interval a second time, or a sync word on ``tester_so``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
   * - ``probe_sticky_parity``, ``probe_sticky_parity_mfg``,
       ``probe_sticky_train``, ``probe_sticky_train_mfg``,
       ``probe_sticky_toggle``
     - one fault of a check in a BIST or manufacturing run, then ``START``,
       eight rounds of ``LOG_CLEAR`` followed by ``START`` and ``STATUS``
       reads back to back for 20 cycles, ``trst_n`` and ``rst_n``. Each
       round starts the accesses one cycle later or in the other order, so
       that together they reach every cycle from the second to the
       seventeenth after the clear's access edge.
     - BIST fault with the check's cause alone. The error pair reads
       ``(1, 0)`` at every edge from the first one that shows the fault
       until ``rst_n``. ``START`` is refused every time, and every ``STATUS``
       read shows ``ERROR`` and ``START_BLOCKED``. Each ``LOG_CLEAR`` is
       accepted and the log shows BIST fault with the same cause again, the
       other log registers 0, without touching the partition. ``trst_n``
       changes nothing. After ``rst_n`` the log is empty and stays so, and
       the same run passes (or completes).
   * - ``probe_parity_idle``
     - a flip of the tester level with no run active, after a run that
       passed
     - BIST fault with cause 13, no clamp and no ``rh_req``, and the same
       answers to ``LOG_CLEAR`` and ``START`` and the same error pair as
       above
   * - ``probe_sticky_tap_start``
     - cause 13 kept by a compactor flip, the block released, and a TAP
       ``START`` whose scan is swept against an APB ``LOG_CLEAR`` over 41
       edges, so that the clear lands before, on and after the edge that
       serves the ``START`` (15 edges after Exit1-DR, found from the error
       pair of a TAP ``LOG_CLEAR`` alone before row V1 of the design review
       was fixed)
     - every ``START`` answered with ``ERROR`` and no ``q_reqn`` falling,
       the cause logged again after each clear, and the error pair at
       ``(1, 0)`` throughout
   * - ``probe_toggle_later_pattern``
     - the selection bit of one group held at 0 from ``START``, interval 0
       with share 0 and interval 1 with share 1
     - no exit before the window of the first pattern of interval 1 that
       holds the group (the third or later, from the model's selection), then
       cause 15 alone
   * - ``probe_toggle_retry``
     - a group added, and in a second run a group dropped, in the retry's
       window that loads pattern 0 of interval 1 again (share 5)
     - causes 0 and 15, interval 0 pass, interval 1 unclassified, ``RETRIES``
       as the model has it
   * - ``probe_toggle_diag``
     - a group added in the diagnostic re-run of interval 1 (share 5), in the
       window that loads pattern 2
     - causes 0 and 15, the model's classes, ``DIAG_RUN`` and ``DIAG_CLEAN``
       0, and the fail FIFO a prefix of the model's entries
   * - ``probe_toggle_no_hold``
     - a selection bit held at 1 from shift 2 of a BIST run's flush window,
       and from the start of a manufacturing run
     - cause 15 alone, in the flush window and at the manufacturing run's
       first shift
   * - ``probe_capture_interval``
     - three intervals whose middle record differs from the outer ones in
       one field (A pulses, B pulses, order, stagger), with that bit of the
       committed setting held at the outer records' value
     - interval 0's trains unchanged, then cause 14 alone at the first shift
       after interval 1's first train. In a fifth case (A first, stagger 0
       held at 1) the pulses do not change, so the run must pass.
   * - ``probe_capture_droop``
     - a wrong first train and a droop pause of 600 cycles after it
     - cause 14 at the first shift after the resume
   * - ``probe_capture_record_wait``
     - a wrong train in interval 1 of three one-pattern intervals, with
       record 2 answered 500 cycles late
     - cause 14 at the first shift of window 2, after the wait
   * - ``probe_capture_stop_retry``
     - a wrong first train of interval 1 in the boundary window, whose unload
       ends interval 0 with a mismatch, once with ``STOP_ON_FAIL`` and once
       with a retry
     - with the stop, a fail with cause 0 alone when no shift follows the
       train, as the specification leaves such a train unchecked. With the
       retry, causes 0 and 14 at the retry's first shift.
   * - ``probe_capture_mode_change``
     - a BIST run with ``CAPTURE`` written, manufacturing runs after it, and
       runs whose committed setting is held at the other mode's value (the
       last record's in manufacturing mode, ``CAPTURE``'s in BIST mode)
     - the legal runs pass or complete, and the held ones end with cause 14
       at the second window's first shift
   * - ``probe_parity_late``
     - compactor flips in the hold after a BIST run's flush window, in the
       first window of a retry, in a manufacturing run's sync slots and in
       its flush window
     - BIST fault with cause 13, and cause 0 where a mismatch came first
   * - ``probe_sequence_settings``
     - every legal capture setting once, two intervals a BIST run with shares
       that take every value in both intervals, ``CAPTURE`` written with
       other settings, and a manufacturing run after every fourth BIST run,
       all without ``rst_n``
     - the model's log with none of causes 13 to 15, and each train and
       each set of held groups that of its own interval
   * - ``probe_sequence_orders``
     - runs that use up ``RETRY_LIMIT`` 3 and the diagnostic re-run of every
       interval, twice with two intervals and twice with one, without
       ``rst_n``
     - the model's log and diagnostics every time, because the order counts
       start again at ``START``

All nineteen passed when they were added, each in under 5 s (``make
build/results/top/probe_<name>``). Every detection reaches ``rh_req`` in 6 to
10 cycles (``bist_fault_to_rh_req_cycles``), measured from the upset, from
the first shift after a wrong train, or from the first shift of the window
that holds the missing group. From the first wrong capture pulse it takes 12
to 17 cycles when the next shift follows at once, but 672 cycles across the
droop pause and 524 across the record wait (``train_to_rh_req_cycles``),
because the train is checked only at the next shift, as the specification's
paragraph on capture trains says. The partition stays quiesced and clamped
through the pause and the wait. In the stop case the wrong train is never
checked and the run reads fail, which is not a wrong pass.

A ``LOG_CLEAR`` that meets a cause still held by a check must leave the
error pair at ``(1, 0)`` and ``STATUS.ERROR`` at 1 (row V1 of the design
review). On the RTL of release 1.2 before that fix, the five
``probe_sticky_*`` tests, ``probe_parity_idle`` and
``probe_sticky_tap_start`` fail: the error pair reads ``(0, 1)`` in the cycle
after the clear's access edge, and a ``STATUS`` read two cycles after that
edge shows ``ERROR`` clear. ``START`` is refused throughout, also in that
cycle. With the fix all seven pass, and the pair stays at ``(1, 0)`` from
the fault to ``rst_n``. The bus reaches ``STATUS`` no earlier than two cycles after the
clear's access edge, so the cycle right after it is covered by the error
pair alone.

Not run: a table wait or a diagnostic-word wait after a wrong train, and an
APB ``LOG_CLEAR`` against a TAP ``START`` at other ``tck`` phases than the
one the sweep uses.

Safe state after a stuck sequencer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``safe_state_status`` holds the sequencer's state register at its idle state
from before ``START`` in a BIST run of two intervals of four patterns at
L = 16, so the run is accepted and never started. The guard logs cause 14,
its normal exit never comes, and its self-check takes the safe state by
itself. The test reads ``STATUS`` back to back from ``START`` until the safe
state has lasted 4,096 cycles. It runs twice, the second time with the
reads one cycle later, so that between them every edge is read. It
expects:

* ``clamp_en`` high, ``q_reqn`` low, ``scan_en`` low, ``rh_req`` high, the
  error pair at ``(1, 0)`` and no partition clock pulse at every edge from
  the rise of ``rh_req``, and ``rh_req`` within 256 cycles of the first
  edge with the error set;
* ``STATUS.RUN_ACTIVE`` and ``STATUS.ISOLATED`` set, with ``OWNER`` 1, in
  every read from the one whose access edge follows the rise of ``rh_req``
  until ``rst_n``, and ``ERROR`` and ``START_BLOCKED`` from two cycles
  later. The self-check decides an edge before ``rh_req`` rises, and an APB
  read is served in its setup phase, so a read whose setup phase meets the
  rise of ``rh_req`` answers with the values from before the decision;
* ``RESULT`` at BIST fault with ``ERROR``, ``CAUSE`` at cause 14, with cause 20
  allowed beside it (a state held at idle after ``START`` can leave the
  sequencer's run report high), and
  the same values after a ``LOG_CLEAR``, with ``START`` refused before and
  after it;
* a configuration write and ``RELEASE`` accepted, because the run counts as
  active for requests only until ``RESULT`` has left running, and then
  ``OWNER`` 0 with the other flags unchanged;
* the reset values of the outputs at every edge of ``rst_n`` and the first
  edge after it, the reset controller released, and ``RESULT``, ``CAUSE``
  and ``STATUS`` 0 after it, with the register still held;
* the same run without the fault ending as the model predicts.

On the RTL of release 1.2 before the fix of row C1 of the design review the
test fails on the two ``STATUS`` bits alone. Both read 1 in the first reads
after ``START``, and 0 from about 130 cycles before ``rh_req`` rises until
``rst_n``. With the fix the test passes, and both bits read 1 from the first
read served after the rise of ``rh_req``. Before that they still read 0 for
about 130 cycles, while ``q_reqn`` is low and ``clamp_en`` high. The
specification now says that both bits show the sequencer's report and the
run lock between a detected sequencer fault and the decision, so the test
prints them there and does not fail.

LOG_CLEAR before the decision and a left-out commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run BIST runs at L = 16 with four patterns per interval. The
expected log comes from the model's ``log_clear()`` and
``missed_commit_cause()``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
   * - ``gap_log_clear_seq_idle``
     - the sequencer's state held at idle in the second window, then an APB
       ``LOG_CLEAR`` and a ``START`` once ``RESULT`` reads BIST fault, at
       four points from just after the run end to five edges before
       ``rh_req`` rises
     - ``RESULT``, ``CAUSE`` and ``STATUS.ERROR`` unchanged by the clear, the
       error pair never back at ``(0, 1)``, ``START`` refused, ``rh_req``
       within 256 cycles of the upset, then the safe state with cause 14
   * - ``gap_log_clear_idle_report``
     - the same, with the run and isolation bits of the sequencer's report
       forced to 0 in the cycle of the upset
     - the same
   * - ``gap_log_clear_after_run``
     - ``LOG_CLEAR`` after a run that ends in a fail, then ``START``
     - the whole log cleared, the error pair at ``(0, 1)``, the second run
       as the model predicts
   * - ``gap_tp_commit_missed``
     - three intervals with different test-point words, the sequencer's
       commit strobe cleared and its word flop put back from the last shift
       of interval 0 until three edges after the commit edge
     - cause 19, ``RESULT`` at BIST fault and never pass or fail, ``rh_req``
       within 256 cycles of the commit edge
   * - ``gap_tp_commit_missed_equal``
     - the same, with the words of intervals 0 and 1 equal
     - no cause 19, and the log as the model predicts (pass)

Without the forced report the guard also logs cause 20, which is held until
``rst_n``, so a ``LOG_CLEAR`` logs it again and keeps ``RESULT``,
``STATUS.ERROR`` and the refusal of ``START`` whatever else the clear does.
``gap_log_clear_seq_idle`` can therefore see only a change of the other
cause bits, and ``gap_log_clear_idle_report`` covers the rest.

Before the fixes of rows C4 and C5 of the design review, the two controls
passed and the other three failed. In ``gap_log_clear_seq_idle`` every clear
dropped cause 14 (``CAUSE`` 0x104000 read 0x100000). In
``gap_log_clear_idle_report`` every clear set ``RESULT`` and ``CAUSE`` to 0
and dropped the error pair to ``(0, 1)``. After the first three clears
``STATUS.ERROR`` read 0 and the ``START`` that followed was accepted, and the
clear 14 edges before the rise of ``rh_req`` delayed that rise to 260 cycles
after the upset. In ``gap_tp_commit_missed`` the guard logged no cause 19,
``tp_en`` kept the word of interval 0 after the commit edge, and the run read
pass. The partition model has no test points there, so that wrong pass is
what the missing check cost. With the fixes all five pass, and in
``gap_tp_commit_missed`` ``rh_req`` rises seven cycles after the commit
edge that was left out. Each test takes under 1 s.

What is not run
---------------

Every unit was laid out again for this release and the joined timing was
run on them (``make pnr``), as the implementation document says. The model
side of the manufacturing tests (streams, expected outputs, X marking, the
fault's predicted slots) and the tester model are also checked by ``make
test-model``. ``dv/known_failures.txt`` lists no test. In release 1.0 it
listed ``progress_fault_free``, whose fault-free run with ``WDOG_PROGRESS``
below 30 cycles ended with a progress timeout after its last shift, because
the sequencer holds the exit for 36 cycles after the flush window. That was
a wrong fail (row P1 of the design review). The specification now gives
every watchdog a minimum and the register refuses a lower value, and the
test runs at every minimum. Two test-point cases were listed for a while
because the specification left their answers open: ``tp_rh_ack_never``
(whether ``tp_mode`` stays high while the exit waits for an ``rh_ack`` that
never comes) and ``tap_rst_n_held`` (what a ``START`` served just before
``rst_n`` answers). The specification now states both, and the tests follow
it. Four others failed when they were written and pass since the fixes of
rows I1, I2, I3 and G1 of the design review (``qdeny_no_answer``,
``abort_quiesce_no_answer``, ``qdeny_no_wake``) and of the header status
(``otp_header_ok_start``).

The fault flow in ``dv/fault`` generates test cubes with a SAT solver for
the faults that intervals 0 to 14 leave undetected, packs them into the
patterns of interval 15, and encodes them with the model's top-up solver,
as the reference partition's document describes. Within its limits (500
conflicts per fault and 1,500 s overall) it settled about 3% of its targets,
so the top-up interval adds little coverage to the reference partition. Its
figures are in that document, measured by ``make fault-coverage``.

The figures of the self-fault campaign come from the final netlists of this
release. ``make coverage``, ``make mutants`` and the ``make formal`` times
are from the two-core ``.ci/run`` of this release.

The measured figures of these tests are printed by ``make -f dv/top/top.mk
top-metrics`` after a test run. One diagnostic re-run of an interval of 16
patterns at L = 200 costs 13,716 cycles (``diag_rerun_cycles``, from
``top/diag_cost`` run alone on the test-point RTL, against 13,712 in release
1.0). An injected upset raises ``rh_req`` at most 10 cycles
after the fault in the injection tests and at most 7 cycles over
``top/inject_onehot_sweep`` (``bist_fault_to_rh_req_cycles``), against the
specification's limit of 256 cycles.
