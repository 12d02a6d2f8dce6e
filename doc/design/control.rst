Run control
~~~~~~~~~~~

Run control is two units. ``uvl_seq`` decides when every shift, capture,
reseed, injection and shadow load happens, and ``uvl_occ`` turns its strobes
into clean pulses on ``part_clk_a`` and ``part_clk_b``. Neither unit touches
data. The seed and the mask base go from ``uvl_store`` straight to
``uvl_prpg`` and ``uvl_xmask``, and the sequencer sends the strobes that load
them. The sequencer counts and compares small numbers (8-bit shift and
pattern counters, 5-bit capture timer, an 8-bit selector), so every path is
far shorter than a 32-bit add.

The sequencer is six modules. ``uvl_seq`` holds the run state machine, the
slot decision and the output flops, and instantiates the other five:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``uvl_seq_window``
     - shift, pattern and interval counters of the load and unload side, the
       warm-up count, the unload tag, ``unload_next`` and the diagnostic
       re-run flags
   * - ``uvl_seq_capture``
     - capture window arithmetic, capture timer, scan enable rise schedule
       and the shadow-load timing
   * - ``uvl_seq_slot``
     - the slot pipeline that turns a decision into the per-slot strobes
   * - ``uvl_seq_toggle``
     - the low-toggle group selector
   * - ``uvl_seq_stream``
     - ``D`` and ``C`` of the interval and the stream slices that each slot
       decision asks for

Sequencer slots
^^^^^^^^^^^^^^^

A window is ``L`` slots of four ``clk`` cycles. We decide each slot four
cycles ahead of its shift edge ``e``, in the cycle that ends at ``e-4``, and
call that cycle the slot boundary. Everything that may hold a slot back is
looked at there and only there: a retry or stop from the guard, the droop
pause, a missing record at the start of an interval, and overrides that are
not yet staged at the start of a window. A slot that goes then runs a fixed
pattern from the slot pipeline, so the per-shift strobes always keep their
phase.

.. list-table::
   :header-rows: 1

   * - Cycle ending at
     - Strobe
     - Only when
   * - ``e-4``
     - slot decision
     -
   * - ``e-3``
     - ``seq_guard_t.window_start``
     - shift 0 of a window
   * - ``e-3``
     - ``seq_prpg_t.reseed`` and ``seq_guard_t.load_commit``
     - first slot of window ``i*P``, BIST mode
   * - ``e-3``
     - ``seq_decomp_t.stream_step`` for slot 0
     - first slot of a top-up interval
   * - ``e-2``
     - ``seq_prpg_t.step`` for shift 0
     - first slot of window ``i*P``, BIST mode
   * - ``e-1``
     - ``seq_unload_t.sample`` with its tag, ``seq_occ_t.shift``
     - not in a sync or warm-up slot
   * - ``e+1``
     - ``seq_decomp_sample``
     - manufacturing mode, not in a sync slot
   * - ``e+1``
     - ``seq_decomp_t.stream_step`` for the next slot
     - the next slot is a deterministic slot
   * - ``e+2``
     - ``seq_prpg_t.step`` for the next shift, with ``hold_groups``
     - ``seq_tester_t.sync`` instead in a sync slot

In a window the next boundary is the current shift edge, so the slots follow
each other every four cycles. A paused slot keeps the grid and is decided
again four cycles later, which gives the data schedule unchanged and only
delayed. Because the reseed comes after the boundary, a reseed that meets a
droop pause waits for the resume, as the specification asks. The ring step of
a shift is never on a shift edge or next to one, and reseed and step never
fall in one cycle (the bound checker asserts both).

A slot's step is still in flight when the next slot is decided, so the slot
pipeline keeps one short shift register per kind of strobe (shift, sample,
step, hold, sync framing) rather than one register with a slot type.

The unload tag is loaded at the boundary and held until the next one. It
names the pattern loaded by the previous window, and it is unload-invalid in
the first window of a run, of a retry and of a diagnostic re-run.

Capture window
^^^^^^^^^^^^^^

The slot that shifts the last bit of a window starts the capture timer. The
timer reads 4 in the cycle that ends at the last shift edge ``s``, so its
value is the offset from ``s`` plus four. The capture setting of an interval,
and the last pulse ``tl`` and next shift ``d`` of the specification's capture
window, are worked out once, when the interval's first window is decided.

.. list-table::
   :header-rows: 1

   * - Timer
     - Action at the end of that cycle
   * - 4
     - scan enable intent falls, so the port falls at ``s+1``
   * - 4, 5
     - ``seq_xmask_t.commit`` with ``pending_load``, then
       ``seq_store_t.release_stage`` (only in window ``i*P``, and the release
       in BIST mode only)
   * - ``K+2``
     - ``seq_occ_t.capture``, the OCC places the first pulse at ``s+K+1``
   * - ``tl+4``
     - scan enable intent rises, so the port rises at ``tl+1``
   * - ``d``
     - boundary of the next window's first slot

The rise can come one cycle after the next boundary (``K = 2`` with an even
``tl+K+1``). That boundary may already start the next capture window when
``L = 1``, or latch the next interval's setting, so the rise is scheduled as
a bit in a small shift register at the start of each capture rather than by
comparing with the timer. The register has 20 bits, because the latest rise
of any legal setting (A first, stagger 6, four B pulses) is bit 19 with one
or two partition stages. Release 1.1 had 24, and no setting ever set the top
four.

The sequencer never waits for the OCC inside a window. ``tl`` and ``d``
follow from the specification's formula, and the OCC places its pulses by
the same rules relative to the capture strobe. The seq unit test (``make
unit-seq``) measures ``d`` for every legal setting in both modes with
``K = 2`` and ``K = 3`` and finds it equal to the formula, at most 20.

Run state machine
^^^^^^^^^^^^^^^^^

The states are one-hot (``seq_state_e``).

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Leaves on
   * - ``SEQ_IDLE``
     - no run
     - accepted ``START``
   * - ``SEQ_ENTRY``
     - ``seq_isol_t.entry`` and ``seq_store_t.start`` issued
     - ``entry_done``, ``cancelled``, ``exit_done`` or ``exit_run``
   * - ``SEQ_SETTLE``
     - scan enable intent high, waiting for a B edge
     - first slot boundary
   * - ``SEQ_RECORD``
     - waiting for ``head_valid`` before window ``i*P``, or for
       ``unload_ready`` before a window that unloads
       (``seq_guard_t.record_wait``)
     - slot boundary with the record and the overrides
   * - ``SEQ_SHIFT``
     - sync and warm-up slots and the slots of a window, paused slots
       included
     - last slot decided
   * - ``SEQ_CAPTURE``
     - capture timer running
     - timer at ``d``
   * - ``SEQ_DRAIN``
     - flush window done, waiting ``DRAIN_CYCLES`` for the last compare
     - drain done, retry or stop
   * - ``SEQ_HALT``
     - ``seq_occ_t.stop``, scan enable intent low
     - OCC neither busy nor in the cycle of its last pulse
       (``capture_done``)
   * - ``SEQ_EXIT``
     - ``seq_isol_t.exit``
     - ``exit_done``
   * - ``SEQ_CANCEL``
     - ``seq_isol_t.cancel``
     - ``cancelled``

Every decode of the state reads ``state_decode``, which is the state when it
is one-hot and zero otherwise, so a state with a second hot bit (a
single-event upset, say) never passes for ``SEQ_IDLE`` or for a window state.
Such a state takes the default branch. During a run it goes to ``SEQ_EXIT``
once ``uvl_isol`` has reported ``entry_done`` or the guard has flagged a
Q-channel timeout, and to ``SEQ_CANCEL`` before that. With no run it goes to
``SEQ_IDLE``. The guard logs it as cause 11 from its own copy of the state.

The first slot boundary falls in the first settle cycle at the earliest, so
the first shift edge comes at least five edges after the scan enable intent
rises. With the specification's ``K`` of at most 3 the partition flops
therefore see the scan enable high at least one edge before the first shift,
and no extra settle counter is needed (a larger ``K`` stops elaboration).

``guard_seq_t.exit_run`` and ``isol_seq_t.droop_abort`` are taken in any
cycle, not only at a boundary. From the windows they go to ``SEQ_HALT``,
where the OCC stop takes effect at the next pulse boundary, and
``seq_isol_t.exit`` follows two or three cycles after the request. We take
``droop_abort`` ourselves rather than waiting for the guard's order, so a
manufacturing run stops within the slot in which the tester lost lockstep.
The guard still logs the cause and orders the exit a cycle or two later.
Before ``entry_done`` ``exit_run`` raises ``cancel``, or ``exit`` when the
guard flags a Q-channel timeout. A pulse whose strobe was already issued
completes, and no later strobe is issued.

A retry waits for the next boundary, so a started capture train and its scan
enable rise complete. With one-shift windows the slot in flight is a whole
unload, so its signature still reaches the guard after ``retry_start``, and
the guard ignores compares until the retry's first record commit. There we pulse ``seq_store_t.restart`` with
``first_index`` set to the retried interval and ``seq_guard_t.retry_start``,
set the window counters back to pattern 0 of that interval with an
unload-invalid tag, and wait in ``SEQ_RECORD`` for the fresh record. The
replay then runs exactly as the first attempt did, through the boundary window
into the next interval. A stop also waits for the boundary and then ends the
run without a flush.

After the flush window (unload only, no capture) we pulse
``seq_guard_t.flush_done`` and hold the exit for ``DRAIN_CYCLES`` (36). This
covers the compactor, MISR and guard latency of the last compare, so that a
retry of the last interval is still taken. The guard must answer a last
compare with ``retry`` or ``stop`` within that time, counted from the flush
window's last sample. ``retry`` and ``stop`` are read as one-cycle pulses.
A manufacturing run has no compare, so a ``retry`` there is dropped.

Manufacturing mode
^^^^^^^^^^^^^^^^^^

A manufacturing run never waits for a record. ``seq_store_t.start`` is still
pulsed, so ``uvl_store`` clears ``HEADER_OK``, but the store reads nothing in
this mode.
We pulse ``seq_prpg_t.clear`` in the first settle cycle, and the first slot
boundary then decides slot 0, whose first edge ``E_0`` is the B edge four
cycles later. The run opens with ``SYNC_SLOTS`` (8) sync slots and then
``WARMUP_SLOTS`` (8) warm-up slots, counted together in ``uvl_seq_window``.
Both kinds are decided like shift slots, on the same grid, but the window
counters stay at window 0 and no shift is issued.

* Sync slot ``n`` (0 to 7) raises only ``seq_tester_t.sync`` (``odd`` for odd
  ``n``) in the cycle that ends at ``E_n+2``. There is no sample and no ring
  step, so the ring holds at zero and ``tester_si`` is ignored.
* Warm-up slot ``n`` (8 to 15) raises ``seq_decomp_sample`` in the cycle that
  ends at ``E_n+1`` and ``seq_prpg_t.step`` in the cycle that ends at
  ``E_n+2``, without ``sync``, so ``tester_so`` is 0.

The decision of slot 15 is followed four cycles later by the decision of
shift 0 of window 0, so the first shift edge is ``E_16``.

From there every shift slot samples ``tester_si`` and steps the ring with its
injection exactly as a warm-up slot does. Capture slots have no decision, so
they carry neither. The capture distance is rounded to a multiple of four
and no droop pause, record or override wait exists in this mode, so the
slots follow without gaps. Every interval's first window still latches the
``CAPTURE`` register and issues ``seq_xmask_t.commit`` at its capture, so
``uvl_xmask`` sees the same commit schedule in both modes. There is no
reseed, ``load_commit`` or ``release_stage`` in this mode.

The guard counts shifts per window and the flush in this mode, and those
events are unchanged. The warm-up adds ring steps and no shift pulses. We
count a sync strobe as progress for the guard's progress watchdog, as we do a
ring step, so the 32 cycles of sync slots never look like a stall.

Low-toggle selection
^^^^^^^^^^^^^^^^^^^^

``uvl_seq_toggle`` computes the groups that a window holds at the decision
of the window's first slot, in BIST mode and outside the flush window. At an
interval's first window it restarts the 8-bit selector from
``0x80 | interval`` and takes the share ``n`` from the record (``LOW_TOGGLE``),
and at every later window it steps the selector once. The held groups are
``n`` consecutive groups from ``S[2:0]``, a thermometer code rotated by the
low three bits, and they are registered with the window.

A held chain must repeat its shift-0 value, so the hold applies to the steps
that prepare shifts 1 to ``L-1``: the steps after shift slots 0 to ``L-2``.
The step after the last shift loads the next pattern's shift 0 and is never
held, and neither is the extra step after a reseed. The slot pipeline carries
one hold bit per decided slot, and ``hold_groups`` is the window's selection
in the step cycle of a slot with that bit set. A retry and a diagnostic
re-run start again at pattern 0 of the interval, so they repeat the
selection. Only ``chain_si`` is held, the ring steps as usual, so the PRPG
parity prediction needs no change.

For example with ``L = 3`` and interval 3 at ``n = 2``, window ``3P``
decides ``S = 0x83`` and holds groups 3 and 4 in the steps after its shifts 0
and 1, and window ``3P+1`` steps to ``S = 0x1B`` and holds groups 3 and 4
again.

Next unload and the override wait
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``seq_store_t.unload_next`` names the pattern that the next window unloads
(interval and pattern of the run) and changes only at the decision of a
window's first slot, where it takes the pattern that this window loads. It
is invalid before window 0, after a retry or re-run decision until the
replay's first window is decided, and after the flush window has been
decided. In BIST mode, at the first slot boundary of a window whose unload
is valid, we hold the window in ``SEQ_RECORD`` while
``store_seq_t.unload_ready`` is low, and look again at every slot boundary,
four cycles apart. The wait only delays the window, every strobe keeps its
place relative to the window's first shift.

``unload_ready`` is sampled at the next first slot boundary, at least six
cycles after ``unload_next`` changed (a one-shift window with the shortest
capture). ``uvl_store`` must therefore drop ``unload_ready`` within five
cycles of a change of ``unload_next``, or the sequencer may take a stale
ready.

Deterministic slots
^^^^^^^^^^^^^^^^^^^

In a top-up interval the shift slots of windows 0 to ``D-1`` inject ``C``
stream bits each. A slot's injection goes into the ring step that loads its
chain inputs, and that step is not in the slot itself. For slot 0 it is the
step after the reseed, and for every later slot ``s`` it is the step at
``e+2`` of slot ``s-1``. So the decision of slot ``s-1`` sends the stream
step for slot ``s``, one cycle ahead of the ring step, and the decision of
an interval's first slot sends two: slot 0's with the reseed and slot 1's
with its own step. The step of the last slot of window ``D-1`` carries no
injection, because it prepares the first shift of the pseudo-random tail,
which loads the phase shift of the ring as the last deterministic slot left
it. ``stream_last`` marks the stream step of slot ``D*L-1``, which is sent by
the decision of shift ``L-2`` of window ``D-1`` (or of window ``D-2`` when
``L = 1``).

``uvl_seq_stream`` takes ``D`` and ``C`` from the staged record at the
reseed decision and keeps them for the interval. The first decision of an
interval reads ``D`` from the staged record itself, since its copy is taken
in that very cycle. ``seq_decomp_t.channels`` also has to be the new ``C``
during that decision, because the decompressor's readiness depends on it.
It switches to the staged record's ``C`` there, but only once the last
stream step of the interval before has left the slot pipeline, and then
stays until the next interval's first decision. The bound checker asserts
that ``channels`` never changes in a cycle with a stream step.

A slot that needs stream bits is decided only while ``decomp_seq_t.ready`` is
high. The decompressor promises two slices with it (or one slice of the
stream's last word), because the stream step of the previous decision is
still in the slot pipeline when the next slot is decided four cycles later.
When ready is low the slot waits at its boundary in ``SEQ_RECORD``, exactly
like a slot waiting for its record, and is decided again at the next
boundary. ``seq_guard_t.stream_wait`` is high through the wait. A retry, a
stop, a droop pause and a missing record or override come first at the
boundary, so a droop pause that meets a stream wait is a pause. The guard
treats a stream wait as a record wait (see `Watchdogs`_), and the droop
limit never counts it. A wait only delays the slot, so it changes no bit that
is shifted.

The sequencer flushes the stream buffer and the decompressor's unpacker
together (``seq_store_t.stream_flush`` and ``seq_decomp_t.flush``, one flop)
at every ``START``, every retry and re-run decision and the first step of
every exit, which includes a stop and the exit of a BIST fault. ``rst_n``
clears both. A stream step that meets the flush is dropped by the
unpacker, and none follows it (the bound checker asserts both).

Manufacturing mode ignores ``D`` and ``C``: no stream step is sent and
``channels`` has no effect on the tester sample.

Diagnostic re-run
^^^^^^^^^^^^^^^^^

A ``guard_seq_t.retry`` with ``retry_diag`` set is taken exactly as a retry:
restart of the record read with ``first_index`` set to the interval,
``retry_start`` to the guard, reseed, one unload-invalid window, patterns 0 to
``P-1`` and the boundary window. Two flags make the difference:

* ``seq_store_t.diag`` rises with the restart and falls at the decision of
  the boundary window, when ``unload_next`` leaves the re-run's interval. It
  is therefore high exactly while ``unload_next`` names a pattern of the
  re-run, which is when ``uvl_store`` must stage a diagnostic word.
* ``win_tag_t.diag`` is set on every unload of the re-run's interval, the
  boundary window's unload of pattern ``P-1`` included, until the next retry
  or the end of the run.

The guard sees ``retry_start`` and the same record, window and flush events
as for a retry.

Test-point word
^^^^^^^^^^^^^^^

``tp_en`` leaves a flop in ``uvl_seq``. At the decision of an interval's
first slot we take the interval's word together with its capture setting,
from the record (``store_seq_t.head.tp_word``) in BIST mode and from
``TP_ENABLE`` (``access_unit_tp``) in manufacturing mode. The word goes onto
``tp_en`` with that slot's shift strobe, in the cycle that ends at ``e-1``, so
the port changes one edge before the interval's first shift edge. The
``scan_en`` port is high on both sides of that edge, and the previous
window's last capture pulse ``tl`` is at least two edges earlier, because
``d`` is at least ``tl+K+1``. The first capture pulse that sees the new word
comes a slot later at the earliest (``L = 1``). For example with ``L = 4``
and ``K = 2`` the word changes at ``e-1``, the window shifts at ``e`` to
``e+12``, and its first capture pulse is at ``e+15``.

``seq_guard_t.tp_commit`` is high in the first cycle that shows a newly
committed word, also when it equals the old one. In that cycle ``tp_en``
equals ``store_seq_t.head.tp_word`` in BIST mode, because the record stays
the head until the window's capture releases it, and ``access_unit_tp`` in
manufacturing mode, so the guard can take its own copy there. ``TP_APPLIED``
reads the port.

A retry or a diagnostic re-run returns through ``SEQ_RECORD`` to the
interval's first window, so it commits word ``i`` again. Until then the port
keeps the word in force. A droop pause at an interval's first slot delays
its decision, so the old word stays on until the resume.

Once the exit is ordered no new word is shown, even if a shift strobe is
still in the slot pipeline. The word stays through ``SEQ_HALT``, which waits
until the OCC has stopped its train and its last pulse has passed, and is
cleared as the state machine moves to ``SEQ_EXIT``. A train that ends by
itself leaves ``OCC_CAPTURE`` one cycle before its last pulse, so the halt
also waits out the cycle of ``occ_seq_t.capture_done``, or the clear would
fall on that pulse. Without a train that is the edge at which the
``scan_en`` port falls. ``tp_en`` is zero in every other state, and
``force_safe`` clears it at the edge after it rises, the edge at which
``rh_req`` rises in the safe state. A capture pulse whose gate enable was set
before ``force_safe`` can still fall on that edge, and no pulse follows it.

Clock controller
^^^^^^^^^^^^^^^^

Each partition clock passes through its own ``uvl_clock_gate``. The gate
enable is one flop per clock, high exactly in the cycle that ends at a wanted
rising edge. That cycle is the low phase of ``clk`` before the edge, and for a
B edge also the low phase of ``clk_b``, so the enable changes a full ``clk``
cycle before the edge it controls and a pulse can never be cut. The enable
flops reset to 1, so both clocks run functionally in and after reset, and
``guard_isol_t.force_safe`` enters their D inputs directly to close both
gates.

.. list-table::
   :header-rows: 1

   * - State
     - Gates
     - Leaves on
   * - ``OCC_FUNCTIONAL``
     - both open
     - ``takeover``
   * - ``OCC_TO_TEST``
     - both closed for ``OFF_CYCLES`` (6)
     - off time done and the ``clk_b`` phase locked
   * - ``OCC_TEST``
     - shift pulses on request
     - capture strobe or ``handback``
   * - ``OCC_CAPTURE``
     - capture trains
     - train done, ``stop`` or ``handback``
   * - ``OCC_TO_FUNC``
     - both closed for ``OFF_CYCLES``
     - off time done
   * - ``OCC_HALT``
     - both closed
     - ``handback``, and never while ``force_safe`` is high

As in the sequencer, every decode reads ``state_decode``, which is zero unless
the state is one-hot. A broken state goes to ``OCC_HALT``, so a second hot bit
on top of ``OCC_TEST`` can never open the gates as ``OCC_FUNCTIONAL``. The
gates stay closed until ``uvl_isol`` orders the handback after ``rh_ack``, and
``OCC_TO_FUNC`` then gives the usual off time. Note that a broken state
outside a run, or before the takeover, also stops the clocks, and since no
handback follows they stay stopped until ``rst_n``. The guard logs the fault
and sets the error in that case.

Six closed cycles are three ``clk_b`` periods, which leaves at least two whole
``clk_b`` cycles without an edge across a handover in either direction.

``tp_mode`` is a flop that is high exactly in ``OCC_TEST`` and
``OCC_CAPTURE``. It rises with the move into ``OCC_TEST`` after the
takeover's off time and falls with the first cycle of ``OCC_TO_FUNC``, which
``uvl_isol`` orders only after ``rh_ack``, so the partition reset is still
asserted and six cycles pass before the first functional edge. It is low in
``OCC_HALT``, in the safe state and from ``rst_n``. Because it comes from the
OCC's own state and not from the sequencer, a ``tp_en`` bit stuck at 1 never
acts on a partition whose clocks run functionally.

A shift strobe in the cycle before a B edge opens both gates for that edge.
On a capture strobe we load two 16-bit train masks, one bit per edge
starting two edges after the strobe, built from the capture setting and the
phase of that edge. Domain A pulses on consecutive edges and domain B on B
edges only, in the programmed order and stagger, with the B start rounded up
to the next B edge. The masks then shift by one bit per cycle into the gate
enables. A stop, ``run`` low or a handback clears them, so the train ends at
a pulse boundary. ``occ_guard_t`` reports each pulse that really happens, one
event per pulse and domain, and ``capture_start`` for each accepted train.

The ``clk_b`` phase comes from a toggle flop in ``clk_b``, reset by
``rst_b_n`` through a reset synchronizer in ``clk_b``. The toggle enters
``clk`` through a two-flop synchronizer because ``rst_b_n`` can move it at any
time. While ``clk_b`` runs the path is synchronous, so a toggle change is
always seen in a cycle that ends just after a B edge. We lock onto the phase
after one full toggle period and from then on run a free phase flop, which we
also hand to the sequencer as ``occ_seq_t.b_edge``. Once locked, a toggle
change that is missing or misplaced sets ``occ_guard_t.phase_error``, which
is held until a toggle is seen in its place again. Before the first lock no
error is raised, so a partition powered up with ``rst_b_n`` held is quiet. A
takeover that finds no running toggle cannot place B pulses, so it waits in
``OCC_TO_TEST`` and raises the phase error once the off time is over.

Limits of this release
^^^^^^^^^^^^^^^^^^^^^^

* The drain time assumes the guard's retry latency stated above. The unit
  tests use a guard model, so that latency is not checked against
  ``uvl_guard`` here.
* The five-cycle limit on ``unload_ready`` after a change of ``unload_next``
  is checked only against the store model of the seq unit test.

Unit tests
^^^^^^^^^^

Both tests check against the specification's rules written again in the
testbench (``make unit-seq`` and ``make unit-occ``). The seq test runs its
program three times, with ``K = 2`` and ``K = 3`` against a model of the OCC,
and with ``K = 2`` against the real ``uvl_occ``, where every gated edge must
be one that a strobe asked for. It follows the ring state through clears,
reseeds and steps, so it checks the data schedule of every shift and not only
the strobe timing, and it checks that every delayed slot had a pause, a
missing record, unstaged overrides or a retry at its boundary.

.. list-table::
   :header-rows: 1

   * - Part of the seq program
     - What it checks
   * - manufacturing runs
     - one clear, eight sync slots four cycles apart with ``sync`` and
       ``odd`` and no sample or step, then eight warm-up slots, a sample and
       an injected step in every warm-up and shift slot and in no other, no
       record or store event, the first shift on ``E_16`` and the chains at
       ring step ``8 + wL + k``
   * - manufacturing retry
     - a guard ``retry`` in a manufacturing run starts no retry and the run
       ends normally
   * - manufacturing droop
     - ``droop_abort`` alone ends the run through the exit
   * - unload wait
     - a store model that stages overrides after a random delay of up to 60
       cycles, ``unload_next`` at every window and the hold of the window
   * - low toggle
     - ``hold_groups`` of every step against the selector written again in
       the testbench, with random shares, droop pauses and a retry
   * - diagnostic re-run
     - the diag bit on exactly the ``P*L`` unloads of the re-run, and
       ``seq_store_t.diag`` at every window, for a middle and the last
       interval
   * - test-point word (every run)
     - the word at every shift edge and capture pulse against the interval's
       word (``TP_ENABLE`` in manufacturing mode), a change only one edge
       before an interval's first shift edge with the ``scan_en`` port high
       on both sides and never at or between the pulses of a train,
       ``tp_commit`` exactly there, and zero before the first shift, in the
       exit and between runs, through retries, re-runs, pauses and aborts
       inside a train
   * - safe state
     - ``force_safe`` in a window and inside a capture train clears
       ``tp_en`` at the next edge and keeps it at zero
   * - abort sweep
     - an abort in every cycle from a capture strobe to past the train's
       end, which meets the cycle in which a train ends by itself
   * - top-up shapes (``topup_shapes``)
     - against a decompressor model with its own stream, the stream steps of
       every slot for ``D = 1`` and ``D = P``, a pseudo-random tail, a single
       slot, ``L = 1``, ``L = 200`` at ``C = 1`` and 8 and random plans, with
       the last mark and the ring data of every shift
   * - top-up waits (``topup_wait``)
     - a slow stream source, every waiting slot held at its boundary with
       ``stream_wait`` high and the data unchanged
   * - top-up retry (``topup_retry``)
     - retries and re-runs of top-up intervals with waits, one restart each
   * - top-up droop (``topup_droop``)
     - droop pauses over stream waits and over the reseed of a top-up
       interval
   * - top-up flush (``topup_flush``)
     - exits at many cycles, a stop and ``rst_n`` in mid-stream, exactly one
       flush at the start and one at the end of each run, and the
       decompressor controls at reset values under ``rst_n``
   * - top-up fields in manufacturing mode (``topup_mfg``)
     - no stream step with top-up records staged

The OCC test checks the pulse placement of every legal capture setting, the
gate latches, the handover gaps and the phase error cases directly on the
gated clocks. It also follows test control from the takeover request (four
cycles without a partition clock edge), the handback request, ``force_safe``
and ``rst_n``, and checks that ``tp_mode`` is high only under test control,
high at every test pulse, high once a takeover is answered and low once a
handback is answered.
