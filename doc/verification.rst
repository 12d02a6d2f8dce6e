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
  active over a chosen range of captures, and one partition-side scan-enable
  stage;
* an OTP model serving an image built by the reference model, with
  programmable latency, bit errors in chosen words and a no-answer mode;
* a Q-channel model per bus port (accept, deny or no answer, with latency), a
  reset controller model (acknowledge latency, or never) and a droop source;
* an APB4 driver and a cycle watchdog per test;
* a record of ``chain_si`` at every shift edge, window by window, with the
  transitions per shift and per 64-chain group, for the low-toggle checks;
* read access to the design's flops by hierarchical name through VPI, for the
  injection tests only. The testbench build makes the flops public
  (``--vpi`` and a Verilator configuration file in ``dv/top``), which changes
  nothing in the design.

The OTP model also serves the override and diagnostic tables that the
reference model places in the image, and its latency can be set per word, so
that a test can make one table late and nothing else.

Every cycle the harness checks the partition-side invariant: from the first
shift pulse until the reset handoff completes, ``clamp_en`` is high and every
``q_reqn`` is low. It also checks the shift and capture timing, the exit
order and the OTP port protocol. After a deliberate upset inside the block
the timing and OTP checks and the design's own assertions are printed as
notes, because the specification then promises detection and the exit, not
the slot timing. The quiesce and clamp invariant, the exit order and the
error pair stay errors.

Invariants
----------

.. list-table::
   :header-rows: 1

   * - Invariant
     - Where it is checked
   * - A fault-free run matches the model's signature in every interval
     - every top-level run test compares ``SIG_LO``/``SIG_HI``, ``RESULT``,
       ``CLASS_LO``/``CLASS_HI`` and the error pair with the model
   * - No X reaches the MISR while the masks cover the X map
     - the model tracks X-derived bits and the harness drives random values
       on X sources, so a leak changes the signature
   * - The partition stays quiesced and clamped from the first shift until
       the handoff completes
     - the harness, every cycle of every test, and the ``uvl_isol`` checker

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
       ``fail_continue``
   * - Intervals, reseed, masks, X sources
     - ``multi_interval_xmask`` (an X source in a chain masked only in the
       previous interval)
   * - Retry
     - ``retry_intermittent`` (a mismatch that passes on retry),
       ``retry_intermittent_p1`` (one pattern per interval, shortest capture
       window), ``retry_fail``, ``abort_retry_gap`` (an abort swept around the
       retry of the last interval)
   * - Aborts and the 256-cycle bound
     - ``abort_quiesce``, ``abort_shift``, ``abort_launch_capture`` (between
       the launch and capture pulses), ``abort_capture``, ``abort_exit``,
       ``abort_random_*``
   * - Q-channel
     - ``qdeny``, ``qch_timeout``, ``qch_wake_timeout``
   * - Droop
     - ``droop_shift``, ``droop_reseed`` (a reseed that coincides with a
       pause), ``droop_limit``, ``droop_random_*``
   * - Capture overhead
     - ``capture_sweep`` (every legal pulse, order and stagger setting, each
       overhead at most 16 cycles)
   * - OTP
     - ``otp_single_bit``, ``otp_double_bit``, ``otp_read_error``,
       ``otp_no_answer``, ``otp_slow``
   * - Reset handoff
     - ``rh_ack_never``, ``rh_ack_stuck``
   * - Resets of one domain, and an access in the first cycle after
     - ``reset_rst_n``, ``reset_rst_n_start``, ``reset_rst_n_random_*``,
       ``reset_rst_b_n``, ``reset_rst_b_n_idle``, ``reset_rst_b_n_held``,
       ``reset_trst_n``
   * - Registers and ownership
     - ``registers``, ``apb_refusal``, ``log_clear_end_race``; same-cycle APB
       and TAP requests in unit test ``access``
   * - Per-pattern X-mask overrides
     - An X source in a chain that only an override covers:
       ``xmask_ovr_first_last`` (first and last pattern of an interval),
       ``xmask_ovr_consecutive``, ``xmask_ovr_boundary`` (the last pattern
       unloaded in the next interval's first window under the previous
       interval's override), ``xmask_ovr_multi`` (eight entries on one
       pattern), ``xmask_ovr_late`` (override words 150 cycles late, the
       windows wait before their first shift and the signatures do not
       change). A broken table is a bad record (cause 9):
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
       the re-run), ``diag_abort_rerun``, ``diag_droop``, ``diag_clean``,
       ``diag_stop_on_fail``, ``diag_result_same`` (the result registers
       with and without ``DIAG_EN``), ``diag_cost`` (cycles of one re-run at
       L = 200 and P = 16)
   * - Self-check injection in the running block
     - A non-one-hot state in ``uvl_seq``, ``uvl_occ``, ``uvl_isol`` and
       ``uvl_store`` (``inject_onehot_*``, and ``inject_onehot_sweep``,
       which flips every bit of the four state registers in turn), a PRPG
       ring bit (``inject_prpg_ring``), a MISR bit (``inject_misr_bit``), a
       bit of the configuration copy (``inject_config_copy``), a stuck chunk
       flop in each compare tree (``inject_compare_tree_a``,
       ``inject_compare_tree_b``). Each must end as a BIST fault with the
       error set and ``rh_req`` within 256 cycles of the fault.
       ``inject_names`` fails by name when a register of the table has moved
   * - Constrained random
     - ``stress_random_*`` (random legal configuration, capture settings, X
       map and masks, intermittent faults, OTP latency and single-bit errors,
       Q-channel and reset latencies, droop pulses), ``stress_abort_*`` (the
       same with an abort or a droop over the limit at a random cycle)

Cover points
------------

Each cover point below is reached by the test named with it.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - Abort between the launch and capture pulses
     - ``abort_launch_capture``
   * - X source in a chain whose mask belongs to the previous interval
     - ``multi_interval_xmask``
   * - Reseed that coincides with a droop pause
     - ``droop_reseed``
   * - APB and TAP requesting a run in the same cycle
     - unit test ``access`` (register file with both request ports)
   * - Mismatch that passes on retry, reported as intermittent
     - ``retry_intermittent``
   * - Worst capture window (one A pulse, stagger 6, four B pulses)
     - ``capture_sweep``, unit tests ``seq`` and ``occ``
   * - Manufacturing-mode capture distance a multiple of 4
     - unit test ``seq``
   * - Stuck interval index repeating records 0 to 7
     - unit test ``guard``
   * - BIST fault with no run active
     - ``reset_rst_b_n_idle``, unit test ``guard``
   * - TAP request held through ``rst_n``
     - unit test ``wrap``
   * - X source on the last pattern of an interval, covered only by that
       interval's override
     - ``xmask_ovr_boundary``
   * - Override entries late, window waiting before its first shift
     - ``xmask_ovr_late``
   * - Eight override entries on one pattern
     - ``xmask_ovr_multi``
   * - Every low-toggle share from 0 to 7
     - ``low_toggle``
   * - Fail FIFO full, pushes dropped and counted
     - ``diag_overflow``
   * - FIFO popped while the run is active
     - ``diag_fifo_live``
   * - Re-run that finds every pattern matching
     - ``diag_clean``
   * - Abort, droop pause and uncorrectable table word during a re-run
     - ``diag_abort_rerun``, ``diag_droop``, ``diag_table_uncorrectable``
   * - BIST fault from an upset flop in each checked unit
     - ``inject_*``

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``prpg``
     - ring sequence against a polynomial model, reseed in mid-stream, phase
       shifter, group hold, injection, parity prediction in every cycle
   * - ``xmask``
     - mask switch at the exact unload boundary, shadow load never leaking
       early, one-pattern intervals
   * - ``compact``
     - a single-chain error reaching exactly its three MISR inputs for every
       chain, masked random values leaving the output unchanged, tester
       outputs, tag latency
   * - ``misr``
     - folding against a polynomial model, interval restart, snapshot, a
       forced MISR flop caught by the parity duplicate
   * - ``seq``
     - slot schedule and data per shift, tags, staging order, flush, record
       wait, retry, stop, exit and cancel, droop pause, every legal capture
       setting in both modes and for two and three scan-enable stages
   * - ``occ``
     - pulse placement for every legal setting, glitch-free gating, handover
       off time, stop at a pulse boundary, ``clk_b`` phase loss
   * - ``isol``
     - entry and exit order, quiesce cancel on deny and abort, timeout exit,
       backstop from every state, droop pause, resume and limit
   * - ``store``
     - SECDED on every bit position, single and double errors in seed,
       signature and control words, header and record checks, prefetch,
       restart and stop
   * - ``access``
     - reset values, refusals, ownership, run lock, same-cycle APB and TAP
       requests, an access in the first cycle after reset
   * - ``guard``
     - compare trees and class paths under forced faults, the configuration
       copy, counts, the stuck-index case, watchdogs, retry policy,
       classification, backstop with a stuck sequencer or isolation unit
   * - ``wrap``
     - clock gate without glitches, four-phase handshake under every reset

Mutants
-------

``make mutants`` applies each row of the mutant table (deliberate test bugs,
one line each) to a copy of the RTL and runs the unit test named in the row.
A row is killed when that test fails, including by its cycle watchdog or a
bound assertion. A build error or a wall-clock time-out is not a kill. The
rows were drawn once with ``shuf`` (``scripts/mutant_draw.sh``), three per
unit, about half in control logic, and the table was committed before the
first run.

A row whose status names an ``eqy`` script is proved equivalent instead of
tested. The proof runs the ``sby`` strategy (base case and induction, depth 5)
on the original and the mutated copy, and an undecided or failed proof counts
as a survivor. Four rows are proved this way: the two in the disabled
per-pattern override stage of ``uvl_xmask``, a domain-B train end moved by one
edge of the wrong parity in ``uvl_occ``, and the reset value of a compare rail
that the guard reads only with its valid bit. One row is waived: the reset
value of the droop warning synchronizer in ``uvl_isol`` lasts two cycles after
``rst_n``, while the warning is read only during the windows of a run, which
cannot start that early. The last full run gave 30 rows, 25 killed by tests,
4 proved equivalent and 1 waived (``make mutants``).

What is not run
---------------

Coverage, formal proofs and layout are not part of this release. The TAP
and manufacturing mode are not built, so nothing here exercises them at the
top level. The top-level tests of per-pattern overrides, low-toggle shift and
diagnostics are in the suite, and those that fail stand in the known-issues
list with their reasons.

The measured figures of these tests are printed by ``make -f dv/top/top.mk
top-metrics`` after a test run: ``diag_rerun_cycles`` from ``top/diag_cost``
and ``bist_fault_to_rh_req_cycles`` from every injection test, against the
specification's limit of 256 cycles.
