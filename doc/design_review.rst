Design review
=============

The plan was read by reviewers who took no part in it, with only the
requirements and the plan in hand. They worked concrete cases through it and
reported the faults they could show. A second reading of the plan later added
four cases (S1 to S4). The extension of the specification with per-pattern
overrides, low-toggle shift, manufacturing framing, diagnostics and the TAP
was read the same way by a reviewer who took no part in it, which added nine
cases (N1 to N9). A code review of the datapath found the two table faults
T1 and T2, and the changes that followed (the generated tables, the guard's
second cause path, the retry and re-run rules at ``L = 1`` and the answer
blanking of the isolation unit) were read again by a reviewer who took no part
in them, which added F1 and F2. A later review of the isolation unit and the
guard's backstop in the RTL added I1 to I3, and a stuck-at fault that the
self-fault campaign found in the guard's gate netlist added G1. A test
written from the specification added P1, which the watchdog minimums now
close. The test points were reviewed twice: TP1 and TP2 come from the
reading of the plan's section on them, and Q1 to Q10 from a reading of the
interface specification's section by a reviewer who took no part in it.
The self-checks added for the self-fault target (compactor stage parity,
the guard's low-toggle copy and capture-train check) were probed with tests
written from the specification alone, which added V1 to V3, and the campaign
on their netlists added C1. Two more sequencer faults of that campaign that
no check saw added C2 and C3, and two places where the specification left
an observable behaviour open added V4 and V5, and the self-fault flow's
skipped PRPG screen added V6. A code review of those changes, with tests
written from the specification, added C4 and C5. The guard campaign of the
next release drew six stuck-at faults in the guard's log that ended in a
wrong pass or a log left at running (G2 to G4), and the known issue of the
run lock in the fault window became G5. Tests written from the specification
for their fixes added G6 and G7, a probe of a stuck result bit added G8, and
the test-point change check that a ``LOG_CLEAR`` could drop added G9.
The deterministic top-up intervals were read by a reviewer who took no part
in them, with the requirements, the plan and the interface specification,
which added TU1 to TU4, and three faults that the top-up tests found when
the units were joined added TU5 to TU7. Cases worked through the laid-out
release 1.5, with tests written from the specification, added L1 to L5, and
a reading of its constraints against the handshake wrapper and the ``clk_b``
phase logic added L6 and L7.
Each row gives
the failing case, its severity, the fix now in the specification or the
design, and the test or run that covers it. A test named
here is in ``make test``: ``unit/NAME`` is a unit testbench and ``top/NAME``
a top-level test, and ``formal/NAME`` is a proof of ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A record prefetched into the stage just committed overwrites the mask
       and expected signature before the unload side uses them, so every
       fault-free multi-interval run fails and X sources leak.
     - high
     - Unload-side fields go into pending registers, switched by the window
       tag. The stage is freed only after that, and records are read by index
       so that a retry reads record ``i`` again.
     - ``top/multi_interval_xmask``, ``top/retry_intermittent``,
       ``top/retry_intermittent_p1``, ``unit/xmask``, ``unit/store``; for
       the per-pattern overrides ``top/xmask_ovr_boundary`` (the last
       pattern's override taken from the previous interval's table),
       ``top/xmask_ovr_first_last``, ``top/xmask_ovr_late``
   * - R2
     - A toggle handshake between ``tck`` and ``clk`` replays or invents a
       TAP access when one side is reset alone.
     - high
     - Four-phase level handshake, acting only on a rising request, with the
       edge detector held in the seen state after ``rst_n``.
     - ``unit/wrap`` (handshake under each reset), ``unit/tap`` (``trst_n``
       at rest and in mid-access, an access right after ``trst_n``),
       ``top/tap_trst_mid_access`` (``trst_n`` at rest after an odd and an
       even number of accesses, and swept over an access),
       ``top/tap_rst_n_mid_access``, ``top/tap_rst_n_held``,
       ``top/tap_first_after_reset``, ``top/reset_trst_n``
   * - R3
     - APB and the TAP both write configuration, and a run mixes their
       settings into a short run that passes.
     - high
     - Ownership taken by the first accepted configuration write or start,
       configuration reset when it is taken, the other side refused, APB
       first in the same cycle.
     - ``unit/access`` (same-cycle requests, a TAP request waiting behind
       APB, non-owner refusal both ways), ``unit/tap`` (every refusal over
       ``REG_ACCESS``), ``top/apb_refusal``, ``top/tap_refusal`` (refusals
       from each side), ``top/tap_ownership_random_*`` (interleaved requests
       from both sides), ``top/tap_same_cycle_start`` (both ``START`` in one
       edge, swept over the ``tck`` phase)
   * - R4
     - A stuck bit in the interval count halves the run, and the guard checks
       its counts against the same register, so the run passes.
     - high
     - Run-length fields are held with a complemented copy that the guard
       checks, the guard counts against that copy, and each record carries
       its own index.
     - ``unit/guard`` (forced bit in the copy), ``unit/store``
       (index mismatch), ``top/inject_config_copy`` (a bit of the
       complemented copy upset in a running block)
   * - R5
     - A droop pause in manufacturing mode breaks the tester's lockstep, and a
       good die fails with no recorded cause.
     - medium
     - In manufacturing mode a droop warning aborts the run with the droop
       cause.
     - ``unit/isol`` (manufacturing droop abort), ``top/mfg_droop``
   * - R6
     - A manufacturing run has no signature, so it can never pass and the
       error is set on every good part.
     - medium
     - A manufacturing run with no cause ends as complete, which does not set
       the error.
     - ``unit/guard``, ``top/mfg_complete`` (a clean run with retry and
       diagnostics enabled ends complete with the error clear),
       ``top/mfg_compressed_l200``, ``top/tap_mfg_run``
   * - R7
     - A deny on one port while another accepts leads to a reset handoff of a
       partition with traffic in flight, and QREQn was raised before a port
       had answered.
     - high
     - Before every port has accepted, a deny or abort waits for every
       answer, raises QREQn everywhere and ends aborted without clamp, clock
       takeover or handoff. A port that never answers is a timeout and takes
       the exit with QREQn held low.
     - ``top/qdeny``, ``top/abort_quiesce``, ``top/qch_timeout``, ``unit/isol``
   * - R8
     - One stuck node in the compare, or one class line feeding both error
       flops, reports a pass for a failing part.
     - high
     - Two compare trees, two separately built class paths, one per error
       flop, and disagreeing rails as a BIST fault.
     - ``unit/guard`` (forced fault on each tree and class path, and on each
       cause flop and reduction of each error rail),
       ``top/inject_compare_tree_a`` and ``top/inject_compare_tree_b`` (a
       stuck chunk flop of each tree in a running block)
   * - R9
     - Four scan-enable stages push the capture window to 18 cycles.
     - medium
     - The partition side is capped at two stages and the stagger at 6, so
       every legal setting stays within 16 cycles.
     - ``unit/seq`` (every legal setting, both stage counts),
       ``top/capture_sweep``
   * - S1
     - A stuck bit in the interval index between sequencer and store makes
       intervals 8 to 15 repeat records 0 to 7, each consistent with its
       request, and the run passes with half its patterns never applied.
     - high
     - The guard keeps its own interval count, retries included, and compares
       it with the index stored in every record used.
     - ``unit/guard`` (index sequence 0 to 7 twice)
   * - S2
     - A BIST fault with no run active, or during quiesce, raises the handoff
       and the partition is reset in mid-transaction with its outputs live.
     - high
     - With no run active a BIST fault is logged and blocks starts, and no
       handoff is requested. During quiesce every cause except a Q-channel
       timeout cancels the quiesce, and the timeout clamps before the
       handoff with QREQn held low.
     - ``unit/guard`` (phase error outside a run), ``unit/isol``
       (timeout exit order), ``top/reset_rst_b_n_idle``, ``top/reset_rst_b_n_held``
   * - S3
     - In manufacturing mode a capture window rounded only to a ``clk_b``
       edge moves the tester off its 4-cycle bit grid.
     - high
     - In manufacturing mode the distance from the last shift to the next is
       rounded up to a multiple of 4, at most 20 edges.
     - ``unit/seq`` (every legal setting in manufacturing mode),
       ``top/mfg_capture_sweep`` (every legal setting against the tester's
       grid, which holds in all 224)
   * - S4
     - A TAP request still high when ``rst_n`` releases looks like a new
       rising request once the synchronizer refills, and the start runs again.
     - high
     - The edge detector is held in the seen state until the synchronizer has
       refilled, and a request already high is acknowledged without being
       executed.
     - ``unit/wrap`` (``rst_n`` alone just after an executed request),
       ``unit/tap`` (a request held through ``rst_n`` is answered with
       ``ERROR`` and not executed), ``top/tap_rst_n_held`` (a ``START`` held
       through ``rst_n`` with ``tck`` stopped, swept from before to after its
       execution)
   * - N1
     - In manufacturing mode ``tester_si`` of warm-up slot 0 is sampled at
       ``E_0 + 1``, before the first sync word can be seen, so a tester that
       aligns on the sync word injects wrong bits into a ring that is never
       reset, and a good die fails.
     - medium
     - Eight sync slots come first, with the ring held at zero and
       ``tester_si`` ignored, then eight warm-up slots with injection.
     - ``unit/seq``, ``unit/decomp`` (the ring stays at zero through the sync
       slots), ``top/mfg_compressed_l200``, ``top/mfg_compressed_short``,
       ``top/mfg_abort_sync``
   * - N2
     - A tester that polls ``BUSY`` with a second ``REG_ACCESS`` scan starts a
       new access at that scan's Update-DR, which replaces the answer it is
       waiting for, and a repeated ``FIFO_POP`` read pops a second entry.
     - medium
     - Update-DR starts an access only if the Capture-DR of the same scan
       showed ``BUSY`` 0, and otherwise sets ``OVERRUN``.
     - ``unit/tap``, ``top/tap_refusal``
   * - N3
     - The progress watchdog was not defined, so a window that waits for
       override entries from a slow but legal OTP, or a droop pause longer
       than ``WDOG_PROGRESS``, could end a good run as a BIST fault.
     - medium
     - The specification defines the progress watchdog, which does not count
       while an OTP read is outstanding, while waiting for a Q-channel answer
       or ``rh_ack``, or during a droop pause.
     - ``unit/guard``, ``top/xmask_ovr_late``, ``top/droop_limit``
   * - N4
     - ``rst_n`` asserted while the TAP samples an answer clears answer bits
       under the sample, so ``RESULT`` 7 (running) can be taken as 1 (pass).
     - medium
     - The answer stays stable through ``rst_n``, and an access that
       ``rst_n`` meets is answered with ``ERROR`` set and ``RDATA`` 0.
     - ``unit/tap``, ``top/tap_rst_n_mid_access``
   * - N5
     - A diagnostic re-run ended early by an abort left ``DIAG_RUN`` and
       ``DIAG_CLEAN`` undefined, so a partial re-run could read as clean.
     - low
     - Both bits are set only when the re-run's last unload has been
       compared. Entries already pushed stay in the FIFO.
     - ``unit/diag``, ``top/diag_abort_rerun``
   * - N6
     - A side that does not own the block pops the FIFO between the owner's
       ``FIFO_HEAD`` and ``FIFO_POP`` reads, and the owner logs one entry's
       interval and pattern with the next entry's groups.
     - low
     - ``FIFO_POP`` is accepted only from the owner, or from either side
       while unowned, and a TAP read that meets an APB access is served
       after it.
     - ``unit/access``
   * - N7
     - The override table and diagnostic table of interval ``i`` are needed
       until the boundary window that unloads its last pattern, after its
       stage may already hold record ``i+2``.
     - low
     - The override and diagnostic tables are unload-side fields that move to
       the pending register with the mask base and the signature.
     - ``top/xmask_ovr_boundary``, ``unit/store``
   * - N8
     - The ``trst_n`` synchronizer holds the TAP in Test-Logic-Reset for two
       ``tck`` edges after release, so a tester that drives ``tap_tms`` low at
       once falls out of step.
     - low
     - The specification states the two edges, and a tester holds
       ``tap_tms`` high for them.
     - ``top/tap_first_after_reset``
   * - N9
     - Three figures in the specification were wrong: a re-run reads two
       records, the shortest window is 804 cycles, and loading the ``MFG_*``
       registers over the TAP takes about 50 us at 40 MHz, not under a
       millisecond at any rate above 1 MHz.
     - low
     - The sentences are corrected. The 47-cycle OTP figure still holds.
     - none, text only
   * - T1
     - Chain ``r + 1`` of a phase-shifter group tapped the ring bits of chain
       ``r`` moved up by one, so it carried the same sequence one shift
       later. 5,508 pairs of chains repeated each other within 2,000 ring
       steps, the coverage depended on how the chains were stitched, and in
       manufacturing mode some cubes could not be encoded (chain 286 repeated
       chain 285 whatever the tester sent).
     - medium
     - The taps come from a generated table whose generator proves that no
       two chains carry the same sequence within 256 x 200 ring steps. The
       galois check proves it again by discrete logarithms.
     - ``model/galois_check``, ``model/model_selftest``,
       ``top/mfg_compressed_l200``, ``make table-figures`` (0 repeating pairs,
       every random cube of 20, 40 and 60 care bits encoded)
   * - T2
     - The compactor column of chain ``r + 1`` was ``x`` times the column of
       chain ``r`` wherever no tap sat on bit 63, so an error on chain ``r``
       at unload shift ``t`` and one on chain ``r + 1`` at shift ``t + 1``
       cancelled in the MISR. 488 neighbouring pairs cancelled one shift
       apart, which is a wrong pass.
     - high
     - The compactor columns come from the same generated table, proved free
       of any pair of chains and offset up to 200 shifts whose errors cancel,
       and with every chain reaching three tester outputs.
     - ``top/alias_neighbour_chains`` (failed on the earlier table),
       ``model/galois_check``, ``unit/compact``
   * - F1
     - A retry is ordered after a mismatch, and an ``ABORT`` or an
       uncorrectable record word ends the run during the replay. Read
       literally, the cause 16 rule (cause 0 with no fail and no intermittent
       interval) added cause 16 to ``CAUSE``, which the design does only when
       no other cause is logged.
     - medium
     - The specification adds "and no other cause" to the rule, as the design
       already does.
     - ``top/retry_replay_abort``, ``top/retry_replay_uncorrectable``
   * - F2
     - An ``ABORT`` swept across the last re-run unload at ``L = 1``: the
       specification gave the ``DIAG_RUN`` and ``DIAG_CLEAN`` outcome only in
       internal terms, so a model could not predict it from the ports.
     - low
     - The requests-that-meet table states the outcome in port terms, with
       the span in which either outcome is allowed.
     - ``top/diag_abort_rerun_l1``
   * - I1
     - Port 0 accepts and never wakes, port 1 denies, ``WDOG_QCH`` is 200.
       The cancel raises ``q_reqn``, the wake-up times out (cause 4) and the
       run ends as a cancel. The guard's backstop kept the Q-channel timeout
       past the run end and, 128 cycles later, clamped the partition, raised
       ``rh_req`` and dropped ``q_reqn`` on a port that had denied, until
       ``rst_n``. A last accept that came within the isolation unit's margin
       after the guard's timeout also ended in a cancel, with the same result.
     - high
     - The backstop counts a Q-channel timeout only while the entry's answer
       wait is in force, up to the first fall of ``qch_wait`` in the run.
       ``uvl_isol`` takes no answer in ``CANCEL_WAIT`` once the answer wait
       has lasted ``WDOG_QCH`` cycles, so a timeout of the answer wait always
       ends in the exit and a later one belongs to a wake-up.
     - ``top/cancel_wake_timeout``, ``top/deny_answer_at_bound``,
       ``top/qdeny_no_wake`` (all three failed before the fix),
       ``unit/isol``, ``formal/isol``
   * - I2
     - Port 0 never answers, port 1 denies 150 cycles after ``q_reqn`` fell,
       ``WDOG_QCH`` is 200, or an ``ABORT`` comes more than about 110 cycles
       into such a quiesce. The guard timed out at about 200 cycles, but the
       isolation unit had restarted its own bound at the deny, so the
       backstop forced the safe state first. The sequencer never saw the end
       of the cancel, and ``RESULT`` read running and ``START`` was refused
       until ``rst_n``.
     - high
     - The answer wait of one ``q_reqn`` edge has one bound in
       ``uvl_isol``, also across ``QUIESCE`` to ``CANCEL_WAIT``, so its own
       Q-channel timeout exit raises ``rh_req`` 19 cycles after the
       ``WDOG_QCH`` bound (``top/deny_late_silent_port``), well before the
       backstop's 128. The specification states that the bound counts from
       the ``q_reqn`` fall.
     - ``top/deny_late_silent_port``, ``top/abort_late_silent_port``,
       ``top/qdeny_no_answer``, ``top/abort_quiesce_no_answer`` (all four
       failed before the fix), ``unit/isol``, ``formal/isol``
   * - G1
     - Interval 0 fails on every attempt with ``RETRY_LIMIT`` at 1, and bit 0
       of interval 0's retry count in the log is stuck at 0, in its flop or
       in the read of the retry policy. The policy allows another attempt
       every time, and only the run bound of ``4 * I`` orders ends the loop
       (17 orders at ``I = 4``, 65 at ``I = 16``). The self-fault run ended
       with the error pair set, ``RESULT`` at running, ``clamp_en`` high and
       no ``rh_req`` after 200,000 cycles.
     - high
     - The guard counts the orders of the interval being retried apart from
       the log. An order past ``RETRY_LIMIT`` retries and the ``DIAG_EN``
       re-run is a count fault (cause 14), and the exit follows.
     - ``unit/guard`` (the retry count cases, which failed on the earlier
       design)
   * - G2
     - In the guard's gate netlist, the ending flag's input to the logged
       flag stuck at 1, or an input of rail B's error cone stuck at 0, sets
       the logged flag with no run and no cause. ``RESULT`` read pass from
       power-up with the error pair clear. The register file refused
       ``START``, but software that reads ``RESULT`` alone took it for a pass.
     - high
     - ``RESULT`` reads pass, intermittent or complete only from a record of
       an ended run held in two forms, a flag in the log and its complement
       in the second copy, each set only for a run whose ``START`` it saw
       itself. Bit 3 of a good code comes from one form and the pattern of
       bits 2 to 0 from the other, and the two forms must agree in every
       cycle (cause 21). With the logged flag stuck, ``RESULT`` reads BIST
       fault.
     - ``top/run_record_logged_stuck``, ``top/run_record_logged_in_run``,
       ``top/run_record_rail_b_error``, ``top/run_record_rail_b_cause_bits``,
       ``top/run_record_form_a_set``, ``top/run_record_form_b_set``,
       ``unit/guard:run_record``, ``selffault/guard``, the guard campaign
       of ``make self-fault``
   * - G3
     - The ending flag's reset pin stuck at 0, its cone stuck at 1, or the
       retry count's input to that cone stuck at 0 left ``RESULT`` at running
       after a completed exit and handoff with the error set. The progress
       watchdog later added cause 7, and ``START`` stayed refused until
       ``rst_n`` with no result to read.
     - medium
     - A cycle in which ``RESULT`` would read running while the sequencer
       and the isolation unit have both been idle for 32 cycles is a BIST
       fault with cause 21, kept until ``rst_n``. The check counts on flops
       of its own and turns the running code into BIST fault in the second
       copy, apart from the log's running and ending flags.
     - ``top/run_record_ending_reset_pin``,
       ``top/run_record_ending_high_power_up``,
       ``top/run_record_running_idle``, ``unit/guard:run_record``,
       ``selffault/guard``
   * - G4
     - A bit of the three-bit ``RESULT`` code stuck at 0 between the guard
       and the register file made running read aborted early in a run. The
       run lock, which looked for the running code, dropped while the
       partition was still shifting, and at the end the fail code read pass
       with the error set.
     - high
     - ``RESULT`` and the interval classes use four-bit codes in which pass,
       intermittent and complete differ from every other code in at least two
       bits. The guard gives the register file a run lock of its own, from
       its running flag, its backstop count and its safe hold.
     - ``top/run_record_result_field``, ``unit/tap`` (every code through the
       TAP), ``unit/access``, ``selffault/guard``
   * - G5
     - Between a detected sequencer fault and the safe-state decision, and
       in the safe state, the run lock followed the sequencer's report and
       ``RESULT``. A sequencer held in idle dropped both, so a configuration
       write, a ``TP_ENABLE`` write, ``RELEASE`` or a ``START`` would have been
       accepted while the partition was still clamped.
     - medium
     - The register file also locks on the guard's own view, its backstop
       count, its safe hold and the isolation unit's busy flag, so one
       faulty report cannot open the lock. ``STATUS.RUN_ACTIVE`` shows the
       lock through the whole window.
     - ``top/run_lock_window_apb``, ``top/run_lock_window_tap``,
       ``top/run_lock_from_start``, ``top/safe_state_status``,
       ``unit/access``, ``unit/tap``
   * - G6
     - A test written for G5 held the sequencer in idle from before
       ``START`` and wrote ``TP_ENABLE`` in every cycle. Writes served 6 to 9
       cycles after ``START`` were accepted, because the guard's lock began
       only with the backstop's count and the run had already ended in the
       guard's view.
     - medium
     - The guard's lock also holds while the isolation sequence runs. It
       ends at the isolation unit's done states, because the whole busy flag
       held the lock and ``STATUS.RUN_ACTIVE`` until ``rst_n`` after a
       completed handoff when a sequencer fault kept ``run_active`` high and
       the isolation unit waiting in its exit-done state.
     - ``top/run_lock_from_start``, ``top/safe_state_status``,
       ``selffault/safety`` (the rows on ``seq_guard_state[4]`` and ``[5]``),
       ``unit/guard:backstop_lock``
   * - G7
     - With the ending flag held at 1 from the second window, the log ends
       the run at once in its own view, so no exit is ordered. The sequencer
       kept shifting until the backstop's safe state, and the handoff never
       completed.
     - medium
     - The second copy orders the exit when the two forms of the run record
       split while it sees a run in progress.
     - ``top/run_record_ending_high_mid_run``, ``unit/guard:run_record``
   * - G8
     - A stuck bit 0 of ``RESULT`` turns fail into none, so ``START`` was
       accepted and a new run overwrote the failing result, although the
       error pair stayed set. Fail and none are one bit apart in any
       four-bit code that keeps the pass codes two bits from the rest.
     - medium
     - ``START`` is refused, and ``STATUS.START_BLOCKED`` reads 1, while the
       error is set as well as while ``RESULT`` is not 0.
     - ``top/run_record_none_with_error``, ``unit/tap``
   * - G9
     - The test-point change check saw a change at a wrong edge in one cycle
       only, so a ``LOG_CLEAR`` after it cleared cause 19 and let ``START``
       run again on a block whose ``tp_en`` path had failed.
     - low
     - The change check keeps its cause until ``rst_n``. The level checks of
       cause 19 log it again for as long as the difference lasts.
     - ``top/run_record_tp_change_held``, ``unit/guard``
   * - I3
     - The backstop has forced the safe state (the sequencer stuck after an
       exit order, say). ``LOG_CLEAR`` cleared ``RESULT``, ``CAUSE`` and the
       error pair to "no error" while ``clamp_en`` and ``rh_req`` stayed high,
       and a ``START`` was then accepted and left ``RESULT`` at running until
       ``rst_n``. Before any clear, ``RESULT`` could also read running for
       ever.
     - high
     - The guard holds the safe state as cause 14 in both check copies, ends
       the run for the log and refuses ``LOG_CLEAR`` in the log, both rails
       and the second copy until ``rst_n``. ``RESULT`` then reads BIST fault
       (or aborted) and ``START`` is refused because the log holds a result.
     - ``unit/guard`` (backstop cases and the partition clamped without a
       run, which failed on the earlier design), ``selffault/safety`` (the
       sequencer fault that ends in the safe state, where a ``LOG_CLEAR``
       must leave the log unchanged)
   * - P1
     - A fault-free run with ``WDOG_PROGRESS`` at 24. The sequencer holds the
       exit for 36 cycles after the flush window with no pulse and no state
       change, so the run ends as a BIST fault with a progress timeout. Values
       of 28 and less failed, 30 and more passed. A wrong fail under a
       configuration that software may write.
     - medium (a wrong fail, never a wrong pass)
     - Each watchdog has a minimum, and a write below it is refused like
       any other illegal value (``PSLVERR`` on APB, ``ERROR`` on the TAP).
       ``WDOG_PROGRESS`` is at least 64, above the 36-cycle hold and the 29
       reads of a waiting window, the longest stretches of a fault-free run
       without a progress event. ``WDOG_QCH``, ``WDOG_OTP`` and
       ``WDOG_RESET`` are at least 16, the block's own part of each wait, and
       the specification tells software to add its responder's latency.
     - ``top/progress_fault_free`` (fault-free BIST, re-run, retry and
       manufacturing runs at every minimum), ``top/wdog_minimum_writes``
       (writes below, at and above each minimum on APB and on the TAP),
       ``top/progress_timeout`` (a stalled sequencer still times out at 64),
       ``unit/access``
   * - TP1
     - A ``tp_en`` bit stuck at 1, or a sequencer that never reaches its exit
       step, leaves a control point enabled while the reset controller has
       released the partition reset and the clamp is the only other enable,
       so the point forces a net of a partition that runs functionally. The
       same holds at entry, where the clamp rises before the clock takeover.
     - high
     - Every point also needs ``tp_mode`` from the clock controller, high only
       from the end of the takeover to the first cycle of the handback (while
       the partition reset is asserted) and cleared by ``rst_n``. The guard's
       safe state clears ``tp_en`` without waiting for the sequencer, and the
       guard checks both outputs every cycle (cause 19).
     - ``top/tp_stuck_all_ones`` (stuck while idle, at ``START`` and from the
       first shift, through the exit and 1000 functional cycles),
       ``top/tp_seq_upset`` (each sequencer state bit flipped in an interval
       with a nonzero word), the port monitor of every top-level test,
       ``formal/tp``, ``formal/occ``, ``unit/guard``
   * - TP2
     - An observe point built as an extra scan flop makes a chain 201 flops
       long: 818 cycles per pattern and 3,350,528 for 4,096 patterns, over the
       budget, or a flop unloaded one pattern late at every interval, retry
       and re-run boundary. A run with every word zero would no longer give
       the signature of the partition without points.
     - medium
     - Test points add no scan flop. An observe point XORs its net into the
       data input of an existing flop, and a control point reads an existing
       flop, both under ``tp_en`` and ``tp_mode``.
     - ``top/tp_zero_words``, ``model/model_selftest`` (every word zero gives
       the signatures of the partition without points), ``make top-full``
   * - Q1
     - A defect holds a point's enable on. With the same group on in every
       interval of the image, the good partition has the point acting in
       every capture too, so every signature matches and every key-on run
       passes while the point acts in functional operation.
     - high
     - An image must leave every group at 0 in at least one interval, and a
       manufacturing program does the same across its runs. The partition's
       fault list includes the enable logic of its points.
     - ``top/tp_control_fault`` and the other test-point tests (their images
       are checked against the rule), the interval words of the reference
       partition (each group off in some interval)
   * - Q2
     - The flush window, the hold before the exit, record waits and the stop
       before a retry keep a word on ``tp_en`` outside the windows as the
       check read them, so a fault-free run would log cause 19.
     - medium
     - ``tp_en`` equals the committed word from the first commit to the
       exit's first step, and the guard's span is the sequencer's run states
       from settle to halt while the isolation unit is active.
     - ``top/tp_applied`` (flush window), ``top/tp_retry``,
       ``top/tp_diag_rerun``, ``unit/guard``
   * - Q3
     - An abort between the launch and the capture pulse ends the train, and
       the exit clears ``tp_en`` while ``scan_en`` is low, which the sentence
       "changes only while scan enable is high" forbids.
     - medium
     - A commit changes ``tp_en`` one edge before a shift edge, with
       ``scan_en`` high. The exit clears it after the train has stopped, and
       no capture pulse follows. The sequencer also waits out the last pulse
       of a train that ends by itself before it clears.
     - ``top/tp_abort_launch_capture``, ``unit/seq`` (an abort at every cycle
       of a train), the port monitor, ``formal/tp``
   * - Q4
     - An observe point folds a net that depends on an X source into an
       unmasked chain, and the signature of a good part depends on RAM
       contents.
     - medium
     - The integration rule asks that a point's net and the flop it reads
       are free of X in test.
     - text only (the rule is the partition's)
   * - Q5
     - A control point on a reset or an observe point after the scan
       multiplexer changes the shifted data in an enabled interval, while the
       rule for all enables zero still holds.
     - medium
     - Points sit only on combinational nets between scan flops, never on a
       clock, reset, scan enable, scan path or test-control net, and an
       observe point feeds the functional data input.
     - text only (the rule is the partition's)
   * - Q6
     - ``tp_mode`` was never checked: stuck at 0 it turns a BIST fault into a
       partition fail, and stuck at 1 it silently removes the second enable.
     - medium
     - The guard compares ``tp_mode`` every cycle with the clock controller's
       state, as cause 19.
     - ``unit/guard`` (stuck at 0 in a run, stuck at 1 outside a run, a
       one-cycle glitch), ``top/tp_mode_stuck`` (held low in mid-run and high
       while idle)
   * - Q7
     - With ``WDOG_OTP`` at the minimum of 16, an OTP of latency 1 can still
       time out, so the minimums alone cannot keep every value free of a
       wrong fail.
     - medium
     - The specification states that the minimums cover the block's own part
       of each wait, that an answer within the value minus 16 never times
       out, and that software adds its responder's latency.
     - ``top/progress_fault_free`` (prompt responders at every minimum)
   * - Q8
     - "State change of the run" was undefined, and the 64 cycles of sync and
       warm-up slots of a manufacturing run could read as one stretch
       without progress at the minimum of 64.
     - medium
     - The progress events are listed (every shift and sync slot, capture
       train and step of the run).
     - ``top/progress_fault_free`` (two manufacturing runs at 64)
   * - Q9
     - The text claimed that any OTP latency up to the timeout keeps a run
       without overrides at full speed, which 12-word records at a latency of
       100 cycles and one pattern per interval disprove.
     - low
     - The prefetch condition is stated: the 12 reads must fit in ``2P-1``
       windows.
     - text only
   * - Q10
     - The word was said to be committed with the mask base, which takes
       effect a window later, and the re-run text did not name the word.
     - low
     - The word is committed with the seed and the capture setting, and a
       re-run uses the same word.
     - text only, ``top/tp_diag_rerun``
   * - V1
     - After a BIST fault from one of the sticky checks, a ``LOG_CLEAR``
       clears the log, and the still-set check logs its cause again one
       cycle later. For that cycle the error pair reads ``(0, 1)``, so a
       safety manager that samples the pair in that cycle sees no error.
     - medium
     - Each error rail loads its error flop at a ``LOG_CLEAR`` from the
       causes of that cycle, the same ones that the clear loads into
       ``CAUSE``, instead of clearing it. A check that stays set keeps the
       pair at ``(1, 0)`` and ``STATUS.ERROR`` at 1 in every cycle, and a
       clear with no check set still returns the pair to ``(0, 1)``. The
       guard checker asserts both (``a_held_cause_keeps_error``,
       ``a_clear_error_follows_cause``).
     - ``top/probe_sticky_parity``, ``top/probe_sticky_train``,
       ``top/probe_sticky_toggle``, ``unit/guard`` (every cycle after the
       clear of a train or selection fault)
   * - V2
     - The capture-train check is made at the next shift or capture start, so
       a droop pause or a wait for record words after a wrong train delays
       the detection: ``rh_req`` rose 672 cycles after the first wrong pulse
       across a pause of 600 cycles.
     - low
     - None needed. The partition stays clamped throughout, and the bound of
       256 cycles runs from the detection, which the tests check.
     - ``top/probe_capture_droop``, ``top/probe_capture_record_wait``
   * - V3
     - A wrong train just before the stop of a run with ``STOP_ON_FAIL`` is
       never checked, because no shift follows it.
     - low
     - None needed. The run already ends as a fail, never as a pass, and a
       retry's first shift checks the train before a retry.
     - ``top/probe_capture_stop_retry``
   * - C1
     - A few faults in the sequencer's state logic make the guard's self-check
       take the safe state with ``STATUS.RUN_ACTIVE`` and
       ``STATUS.ISOLATED`` clear after an accepted ``START``, against the
       specification's definitions of both bits. The partition is held
       clamped with ``rh_req`` high, the error set and ``RESULT`` at BIST
       fault.
     - low
     - The guard sends ``log_t.safe_hold`` (safe state forced after any
       ``START`` since ``rst_n``) to the register file, which ORs it into
       ``STATUS.RUN_ACTIVE`` and ``STATUS.ISOLATED``, so both read 1 in the
       safe state until ``rst_n`` whatever the sequencer reports. The run
       lock is unchanged, so ``LOG_CLEAR`` still clears the diagnostic part
       of the log there.
     - ``top/safe_state_status``, ``unit/guard``, ``unit/access``, and
       ``selffault/safety``, whose three sequencer faults that ended this
       way in the campaign end as self-check errors with the fix.
   * - C2
     - A stuck-at 1 on the sequencer's run report to the register file
       (``seq_access_status``) makes the register file see a run from
       power-on. It refuses every configuration write and ``START``, no run
       starts and nothing passes, but no error is raised, so software learns
       of it only from the refused writes.
     - medium
     - The guard compares both report bits with the sequencer's one-hot
       state in every cycle, in a run and outside it (cause 20). The check
       holds its cause until ``rst_n``, so ``START`` stays blocked and the
       error pair stays at ``(1, 0)``.
     - ``top/status_report_stuck_high``, ``top/status_report_stuck_low``,
       ``top/safe_state_status``, ``top/spec_report_*`` (one-cycle and
       one-edge differences, and the hold over a ``LOG_CLEAR``),
       ``unit/guard``, the mutant rows of ``uvl_guard_health``
   * - C3
     - A sequencer fault moves the change of ``tp_en`` to a cycle that the
       specification does not allow, with the right word, for example onto
       the last capture train of the interval before. The guard's copy of
       the word follows the sequencer's commit strobe, so its value check
       passes, and only the bound checkers see the fault in simulation.
     - medium
     - The guard places the commit edge of every interval's first window from
       its own counts of shift pulses and capture starts, with the run's
       sizes from the complemented configuration copy and retries from its
       own order, and a change of ``tp_en`` at any edge other than a commit,
       the exit's first step or the safe state's clear is cause 19.
     - ``top/tp_commit_early_capture``, ``top/tp_commit_early``,
       ``top/tp_commit_late`` (commit strobe and word moved together),
       ``top/tp_change_early``, ``top/tp_change_late``,
       ``top/tp_change_clean``, ``top/spec_tp_first_early``,
       ``top/spec_tp_first_late``, ``top/spec_tp_retry_late``,
       ``top/spec_tp_rerun_late``, ``top/spec_tp_safe_clear``,
       ``unit/guard``, the mutant rows of ``uvl_guard_count``
   * - V4
     - The specification did not say what ``STATUS`` shows between a
       detected sequencer fault and the self-check's decision on the safe
       state. A sequencer stuck in idle in mid-run ends the run in the
       guard's view, and ``STATUS.RUN_ACTIVE`` and ``STATUS.ISOLATED`` read 0
       for about 130 cycles while the partition is still clamped.
     - low
     - The specification now states it: ``STATUS.ERROR`` is 1 and
       ``RESULT`` reads running or BIST fault in that time, and the two run
       bits show the sequencer's own report and the run lock until the
       decision. The run lock does not hold in that time, so a configuration
       write is accepted there (listed among the known issues). ``LOG_CLEAR``
       is taken up by row C4.
     - ``top/status_seq_fault_window``, ``top/spec_fault_window``,
       ``top/spec_idle_in_flush``, ``top/spec_idle_in_hold``
   * - V5
     - The specification did not say in which APB phase a read is served,
       so a read of a value that changes in the access phase had no defined
       result.
     - low
     - An APB transfer is served in its setup phase. A read returns the
       value of the setup-phase cycle, and a write takes effect at the edge
       that ends it.
     - ``top/apb_serving_phase``
   * - V6
     - The self-fault campaign's replay screen of the PRPG was skipped,
       because the fault-free replay of the PRPG netlist differed from its
       top-level recording from edge 4 on. The top-level run starts from a
       random power-up state in which the reset reaches only some flops
       before the first edge, and the PRPG's chain-input flops have no reset,
       while the replay started from reset values. Every PRPG fault then ran
       at the top level.
     - low
     - The recording begins with the unit's flop state at the first ``clk``
       edge, which the replay loads. Started from X in Icarus with the
       recorded inputs, the PRPG netlist keeps ``chain_si`` unknown until the
       first step of the run and matches the recording after it, so no
       power-up value of those flops reaches a chain. The fault-free replay
       must match its recording at every edge, started with every flop at 0
       and at 1, or the screen is refused and the campaign fails.
     - ``make self-fault`` (the screen decided 47 PRPG faults, and the five
       that also ran at the top level passed there)
   * - C4
     - A sequencer fault that sends its state to idle in mid-run ends the run
       in the guard's view while the partition is still clamped. The run lock
       has dropped, because ``RESULT`` has left running and the report is 0,
       so a ``LOG_CLEAR`` before the safe-state decision is accepted and
       clears ``RESULT``, ``CAUSE`` and the error pair. A ``START`` is then
       accepted, its run start clears the backstop's run history, and
       ``rh_req`` rose 260 cycles after the fault in a test, past the bound
       of 256.
     - high
     - The guard keeps ``LOG_CLEAR`` from its log, both error rails and the
       second copy while the backstop counts, as it does in the safe state,
       so ``LOG_CLEAR`` clears only the diagnostic part of the log there.
       The backstop is armed in a normal exit only before ``rh_req`` rises,
       while ``RESULT`` reads running and the run lock refuses the clear.
     - ``top/gap_log_clear_seq_idle``, ``top/gap_log_clear_idle_report``,
       ``top/gap_log_clear_after_run`` (a clear after a normal run),
       ``unit/guard:log_clear_backstop``, the mutant rows of ``uvl_guard``
   * - C5
     - The guard's copy of the committed test-point word followed the
       sequencer's commit strobe. A fault that loses the strobe together with
       the change of ``tp_en`` (the sequencer's apply term stuck at 0) leaves
       the word of the interval before on the port and in the copy alike,
       so no cause 19 is raised. In a top-level test whose partition model
       has no test points in the groups concerned, the run read pass.
     - medium
     - The guard loads its copy at the commit edge that it places itself, so
       a commit that never happens leaves ``tp_en`` on the old word against
       the new copy, which is cause 19. A commit edge that meets an exit
       order loads nothing, because the sequencer takes no word once it has
       left its window states.
     - ``top/gap_tp_commit_missed``, ``top/gap_tp_commit_missed_equal`` (no
       cause with equal words), ``unit/guard:tp_commit_lost``, the mutant
       rows of ``uvl_guard_health``
   * - TU1
     - ``D = 192``, ``C = 8``, ``L = 200`` and a stream of 4,800 words, with
       bit 3 of the committed ``D`` stuck at 1. Windows 0 to 191 use every
       word and window 192 waits for bits that never come. No read is
       outstanding, so ``WDOG_OTP`` never starts, a wait that the progress
       watchdog skips like a droop pause never times out, and the length
       check at the end of window ``D-1`` is never reached. The partition
       stays clamped with ``scan_en`` high, or ``DROOP.LIMIT`` ends the run
       as aborted with a droop cause, and a legal slow OTP aborts whenever
       the limit is short.
     - high
     - The store checks the length rule with the other rules of word 12
       when it reads the record. A stream wait is a record wait:
       ``WDOG_OTP`` bounds an outstanding read, the progress watchdog counts
       every cycle with no read outstanding, and ``DROOP.LIMIT`` never counts
       it, so a stream that runs out ends as a progress timeout. The guard
       still checks the words injected at the end of window ``D-1`` (cause
       23).
     - ``top/topup_err_len_short``, ``top/topup_err_len_long``,
       ``top/topup_err_d_stuck_seq``, ``top/topup_err_d_stuck_store`` (``D``
       raised and lowered, each a BIST fault with cause 7 or 23 and
       ``rh_req`` within 256 cycles of the latest detection that the
       specification allows),
       ``top/topup_err_stream_timeout``, ``top/topup_slow_droop_limit``,
       ``unit/store:topup_length``, ``unit/decomp:stream_run_out``,
       ``unit/seq:topup_wait``, ``unit/guard:stream_wait``,
       ``unit/guard:topup_length``
   * - TU2
     - ``STOP_ON_FAIL``, interval 14 pseudo-random and 15 top-up. Stream 15
       is read ahead during interval 14, which fails, and the run stops. A
       stop did not flush, so the next run injects the stale words first and
       a good partition fails. Also a pseudo-random interval ``i`` that
       mismatches before a top-up interval ``i+1``: the retry flushed, but
       the reader restarted only a top-up interval's own stream, so the
       replayed boundary window loaded pattern 0 of ``i+1`` from the wrong
       words.
     - medium
     - Every ``START``, retry and re-run, the first step of every exit (a
       stop and a BIST fault included) and ``rst_n`` flush the buffer and
       the unpacker. The store drops the reads in flight at a flush and
       restarts its walk with the record reads, so a stream is read from its
       base every time its record is read for a load. The unpacker never
       takes a word of the next stream before it has left the last word of
       the current one at the last slot.
     - ``top/topup_stop_prefetched``, ``top/topup_retry_before`` (passes as
       intermittent with the model's signatures),
       ``top/topup_retry_intermittent``, ``top/topup_rerun_prefetched``,
       ``top/topup_abort_stream``, ``top/topup_rst_n_stream``,
       ``top/topup_abort_flush``, ``top/topup_rst_n_flush``,
       ``unit/store:stream_flush``, ``unit/store:stream_retry``,
       ``unit/seq:topup_flush``, ``unit/seq:topup_retry``,
       ``unit/decomp:stream_flush``, ``unit/guard:topup_flush``
   * - TU3
     - ``C = 1``, ``L = 200``, ``D = 1`` and a stream of four words. Window 0
       injects words 0 to 2 and bits 0 to 7 of word 3. If bits 8 to 63 of
       word 3 have odd parity, a check of the injected bits against the
       word's parity fails a fault-free run. ``D*L*C`` is a multiple of 64
       only for some ``D`` and ``C``, so partial last words are common.
     - medium
     - The left-over bits of a stream's last word must be 0, which the
       store checks when it reads that word (a bad record otherwise). The
       guard folds the slices injected from a word and compares the fold
       with the word's parity when the unpacker leaves the word, which for
       the last word is at the last slot, and a flush drops the partial
       fold.
     - ``top/topup_c1_partial``, ``top/topup_err_leftover``,
       ``top/topup_stream_single_bit`` (a corrected left-over bit is no bad
       record), ``top/topup_err_buffer_stuck``,
       ``top/topup_err_inject_stuck``, ``unit/store:leftover``,
       ``unit/decomp:stream_last``, ``unit/guard:topup_fold``
   * - TU4
     - The plan worked the OTP rates from an 814-cycle window, but the
       shortest window is 804 cycles. At ``C = 1`` a window needs 20.125
       words (3.125 stream words, 16 override words and a diagnostic word),
       and 804 / 20.125 is 39.95, so an OTP that answers every 40 cycles
       falls about six words behind over 256 patterns.
     - low
     - The specification states 39, 34, 27 and 19 cycles for ``C`` = 1, 2,
       4 and 8, worked from the 804-cycle window, and the store reads stream
       words first.
     - ``top/topup_rate_c1``, ``top/topup_rate_c2``, ``top/topup_rate_c4``,
       ``top/topup_rate_c8`` (the OTP at exactly the stated rate, 16
       override words per pattern and a diagnostic re-run, windows 2 to
       ``P-1`` of the first attempt without a wait),
       ``model/model_selftest`` (the rates from the window length)
   * - TU5
     - The decompressor was given ``C`` only with the sequencer's copy of
       the record, which is taken at the interval's first decision. That
       decision waits for the decompressor's ready, which needs ``C``, so no
       top-up interval ever started and every run with one ended in a
       progress timeout.
     - high
     - The sequencer gives the decompressor the staged record's ``C``
       during the interval's first decision, and switches it only once the
       last stream step of the interval before has left the slot pipeline.
     - every ``top/topup_*`` test that reaches a deterministic slot,
       ``unit/seq:topup_shapes``
   * - TU6
     - ``C = 1`` with channel 5 of the injection register stuck at 1. Every
       deterministic slot injects a 1 on ring bits 40 and 44, which no
       word's parity contains and the ring's parity prediction cannot see,
       so the fold passes and a good partition is classed fail.
     - medium
     - The guard raises cause 22 for a 1 on any of channels ``C`` to 7 in an
       injection.
     - ``top/topup_err_inject_stuck``
   * - TU7
     - The staged ``D`` reached the sequencer and the guard from the same
       flops. A bit of it held at 0 after the record check ran the top-up
       interval as a pseudo-random one in both views, so the guard's slot
       checks saw nothing wrong and the interval was classed fail.
     - medium
     - ``uvl_store`` keeps a second copy of word 12 in each stage for the
       guard, loaded from the decoded word in its own flops, and the guard
       takes ``D``, ``C`` and ``STREAM_LEN`` from it. A held bit in either
       copy now makes the injections differ from the guard's own slot count
       (cause 23) or runs the stream out (cause 7).
     - ``top/topup_err_d_stuck_store``
   * - L1
     - A run whose OTP read is never answered ends with cause 5, but the read
       stays outstanding. The next run quiesces, clamps and raises
       ``scan_en``, then can issue no read, and the OTP timer, which fired
       once for that wait, never fires again. The run hangs with the
       partition isolated.
     - high
     - A read is never issued while an earlier one is unanswered, also
       across runs, and the answer of an earlier run's read is dropped. The
       guard times the OTP wait only while a run is in force and restarts
       its OTP timer at every run start, so that wait ends the new run with
       cause 5 within ``WDOG_OTP`` cycles of ``START``, wherever the ``START``
       falls against the earlier read's own bound.
     - ``top/otp_lost_header``, ``top/otp_lost_record_word``,
       ``top/otp_carried_timeout``, ``top/otp_lost_read_late``,
       ``top/otp_lost_read_near_bound``, ``top/otp_abort_read_outstanding``,
       ``top/otp_carried_start_sweep``, ``unit/guard:otp_carried``, and the
       first five in the second harness build
   * - L2
     - A wake-up or a quiesce cancel times out with one port still in
       ``Q_EXIT`` or ``Q_CONTINUE``. A ``START`` then lowers ``q_reqn`` on
       that port, which Q-channel forbids, and the old ``q_acceptn`` low is
       taken as its accept, so the partition is tested with that bus port
       not quiesced.
     - high
     - The isolation unit lowers ``q_reqn`` only once every port is seen in
       ``Q_RUN``. The wait is bounded by ``WDOG_QCH``, and a port still out
       at the bound ends the run as a BIST fault with cause 4 without any
       request, clamp or handoff. The backstop does not force the safe state
       for that ending.
     - ``top/qch_rerequest_*``, ``top/qch_ready_timeout``,
       ``top/qdeny_ready_wait`` (also in the second harness build with three
       ports and two scan-enable stages), ``unit/isol``,
       ``unit/guard:ready_wait``,
       ``formal/isol`` (``q_reqn`` falls only on ports in ``Q_RUN``), and
       the harness's Q-channel monitor in every top-level test
   * - L3
     - At an OTP answering every 47 cycles, with 16 override words per
       pattern, the reader alternates two override words with one word of
       the next record. Pattern 0's words take 24 reads, and windows 1 and 2
       wait 412 and 100 cycles.
     - medium
     - The table reader asks for the next entry in the cycle its
       predecessor's last word is answered, its walk starts once every word
       of the record has been asked for, and record word 0 is read beside
       the header check. A record word can still be read between the
       tables of two intervals, which the interface specification allows
       (OTP, Read port).
     - ``top/otp_order_overrides``, ``top/otp_order_diag``,
       ``top/otp_read_spacing``, ``unit/store:table_rate``,
       ``unit/store:table_start_order``
   * - L4
     - A bad record 1 found a few edges before window 0's first shift, at
       the other ``clk_b`` phase. The store's unload ready stays high for
       one cycle after the error, and a checker stops the simulation,
       although the run ends correctly.
     - low
     - The unload ready is held low from an OTP error on.
     - ``top/reset_phase_record_stagger7``, ``top/reset_phase_record_index``,
       ``top/reset_phase_record_uncorrectable``, ``unit/store:error_ready``
   * - L5
     - ``rst_n`` rises between two ``clk`` edges and an APB setup phase ends
       at the second edge after it, which the access unit does not yet
       serve. The transfer completes with one wait state, but a checker
       requires zero wait states and stops the simulation.
     - low
     - The checker excuses a setup phase sampled while the unit was in reset
       and bounds such a transfer to one wait state. The interface
       specification states the wait state.
     - ``top/reset_phase_apb_read``, ``top/reset_phase_apb_write``,
       ``top/reset_phase_apb_write_run``, ``top/reset_phase_apb_mid_transfer``
   * - L6
     - The SDC declared ``tck`` and ``clk`` asynchronous and timed no path
       between them. The stale flag and the acknowledge of the TAP handshake
       cross through separate synchronizers and are used together, and the
       request and answer words must settle within a bound, so a long route
       could answer ``ERROR`` for an access that ran or pass a word that had
       not settled.
     - medium
     - Every path between ``tck`` and the synchronous clocks is held to one
       ``clk`` period without clock latency, and the pass check bounds the
       difference between the stale flag and acknowledge paths.
     - ``make pnr`` (unit and joined reports, ``syn/pnr_check.py``)
   * - L7
     - ``clk`` and ``clk_b`` were timed as ideally aligned. The same-edge
       hold into the ``clk_b`` toggle synchronizer had +21.2 ps at the fast
       corner, so a larger skew between the two at the block's pins could
       make the clock controller learn the wrong ``clk_b`` phase.
     - medium
     - The specification gives the integrator a bound of 50 ps, and the SDC
       carries it as uncertainty between the two domains for setup, hold
       and the clock-gate check.
     - ``make pnr`` (``uvl_occ`` and joined reports, ``syn/pnr_check.py``)
