Run control
~~~~~~~~~~~

Run control is two units. ``uvl_seq`` decides when every shift, capture,
reseed and shadow load happens, and ``uvl_occ`` turns its strobes into clean
pulses on ``part_clk_a`` and ``part_clk_b``. Neither unit touches data. The
sequencer only counts and compares small numbers (8-bit shift and pattern
counters, 5-bit capture timer), so every path is far shorter than a 32-bit add.

Sequencer slots
^^^^^^^^^^^^^^^

A window is ``L`` slots of four ``clk`` cycles. We decide each slot four
cycles ahead of its shift edge ``e``, in the cycle that ends at ``e-4``, and
call that cycle the slot boundary. Everything that may hold a slot back is
looked at there and only there: a retry or stop from the guard, the droop
pause, and a missing record at the start of an interval. A slot that goes
then runs a fixed pattern from a small shift register, so the per-shift
strobes always keep their phase.

.. list-table::
   :header-rows: 1

   * - Cycle ending at
     - Strobe
     - Only when
   * - ``e-4``
     - slot decision (``seq_guard_t.window_start`` for shift 0)
     -
   * - ``e-3``
     - ``seq_prpg_t.reseed`` and ``seq_guard_t.load_commit``
     - first slot of window ``i*P``
   * - ``e-2``
     - ``seq_prpg_t.step`` for shift 0
     - first slot of window ``i*P``
   * - ``e-1``
     - ``seq_unload_t.sample`` with its tag, ``seq_occ_t.shift``
     -
   * - ``e+2``
     - ``seq_prpg_t.step`` for the next shift
     -

In a window the next boundary is the current shift edge, so the slots follow
each other every four cycles. A paused slot keeps the grid and is decided
again four cycles later, which gives the data schedule unchanged and only
delayed. Because the reseed comes after the boundary, a reseed that meets a
droop pause waits for the resume, as the specification asks. The ring step of
a shift is never on a shift edge or next to one, and reseed and step never
fall in one cycle (the bound checker asserts both).

The unload tag is loaded at the boundary and held until the next one. It
names the pattern loaded by the previous window, and it is unload-invalid in
the first window of a run and of a retry.

Capture window
^^^^^^^^^^^^^^

The slot that shifts the last bit of a window starts the capture timer. The
timer reads 4 in the cycle that ends at the last shift edge ``s``, so its
value is the offset from ``s`` plus four. The capture setting of an interval,
and the last pulse ``tl`` and next shift ``d`` of the specification's capture
window, are worked out once, when the interval is reseeded.

.. list-table::
   :header-rows: 1

   * - Timer
     - Action at the end of that cycle
   * - 4
     - scan enable intent falls, so the port falls at ``s+1``
   * - 4, 5
     - ``seq_xmask_t.commit`` with ``pending_load``, then
       ``seq_store_t.release_stage`` (only in window ``i*P``)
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
comparing with the timer.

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
     - waiting for ``head_valid`` before window ``i*P``
       (``seq_guard_t.record_wait``)
     - slot boundary with the record
   * - ``SEQ_SHIFT``
     - slots of a window, paused slots included
     - last slot decided
   * - ``SEQ_CAPTURE``
     - capture timer running
     - timer at ``d``
   * - ``SEQ_DRAIN``
     - flush window done, waiting ``DRAIN_CYCLES`` for the last compare
     - drain done, retry or stop
   * - ``SEQ_HALT``
     - ``seq_occ_t.stop``, scan enable intent low
     - OCC not busy
   * - ``SEQ_EXIT``
     - ``seq_isol_t.exit``
     - ``exit_done``
   * - ``SEQ_CANCEL``
     - ``seq_isol_t.cancel``
     - ``cancelled``

The first slot boundary falls in the first settle cycle at the earliest, so
the first shift edge comes at least five edges after the scan enable intent
rises. With the specification's ``K`` of at most 3 the partition flops
therefore see the scan enable high at least one edge before the first shift,
and no extra settle counter is needed (a larger ``K`` stops elaboration).

``guard_seq_t.exit_run`` is taken in any cycle, not only at a boundary. From
the windows it goes to ``SEQ_HALT``, where the OCC stop takes effect at the
next pulse boundary, and ``seq_isol_t.exit`` follows two or three cycles
after the request. Before ``entry_done`` it raises ``cancel``, or ``exit`` when
the guard flags a Q-channel timeout. A pulse whose strobe was already issued
completes, and no later strobe is issued.

A retry waits for the next boundary, so a started capture train and its scan
enable rise complete. There we pulse ``seq_store_t.restart`` with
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
     - both closed until reset
     - ``rst_n``

Six closed cycles are three ``clk_b`` periods, which leaves at least two whole
``clk_b`` cycles without an edge across a handover in either direction.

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

* Manufacturing mode runs like BIST mode in the sequencer, without warm-up,
  injection or tester framing. Only its capture setting (the ``CAPTURE``
  register) and its capture rounding to a multiple of four are built.
* Low-toggle hold is not built, so ``seq_prpg_t.hold_groups`` is 0.
* The drain time assumes the guard's retry latency stated above. The unit
  tests use a guard model, so that latency is not checked against
  ``uvl_guard`` here.

Unit tests
^^^^^^^^^^

Both tests check against the specification's rules written again in the
testbench (``make unit-seq`` and ``make unit-occ``). The seq test runs its
program three times, with ``K = 2`` and ``K = 3`` against a model of the OCC,
and with ``K = 2`` against the real ``uvl_occ``, where every gated edge must
be one that a strobe asked for. It follows the ring state through reseeds and
steps, so it checks the data schedule of every shift and not only the strobe
timing, and it checks that every delayed slot had a pause, a missing record or
a retry at its boundary. The OCC test checks the pulse placement of every
legal capture setting, the gate latches, the handover gaps and the phase
error cases directly on the gated clocks.
