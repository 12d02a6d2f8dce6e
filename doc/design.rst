Uvarovite-LBIST design
======================

The block is one controller clock domain (``clk``) with two small islands: the
``clk_b`` phase toggle and clock gate inside ``uvl_occ``, and the TAP in
``tck``. Every datapath flop runs at full ``clk`` rate, and most take an
explicit enable that fires once per slot of four cycles, at a fixed phase of
the slot. The compactor's later stages and its delay line load in every
cycle, because their readers take them only with the valid bit. The
sequencer owns the slot counter and hands each unit a one-cycle strobe, so
no unit keeps its own notion of the slot.

.. code-block:: text

   APB ──┐                                 ┌── safe_err_p/n
   TAP ──┴─ uvl_access ── cfg, cmd ──┬───── uvl_guard ── backstop ──┐
                                      │         ▲ events, states      │
   OTP ───── uvl_store ── record ─── uvl_seq ───┼──────────────┐     │
                                      │  │  │   │              │     │
                        reseed, step  │  │  └── uvl_occ ── part_clk_a/b
                                      ▼  │      uvl_isol ── q_reqn, clamp_en,
         uvl_decomp ──► uvl_prpg ── chain_si     scan_en, rh_req
                                         │ tag
   chain_so ──► uvl_compact ◄── uvl_xmask
                    │   └──► tester_so
                    ▼
                uvl_misr ──► signature to uvl_guard

Unit contracts
--------------

The bundles between units are packed structs of ``uvl_pkg`` named
``<source>_<destination>_t``. This section gives the timing that each
bundle carries. A strobe is high for exactly one ``clk`` cycle and acts at
the edge that ends that cycle.

Slot schedule
~~~~~~~~~~~~~

``uvl_seq`` numbers the edges of a slot so that the shift edge is phase 0
(a B edge). For shift ``k`` with shift edge ``e``:

.. list-table::
   :header-rows: 1

   * - Edge
     - Event
     - Bundle
   * - ``e-1``
     - ``chain_so`` registered in ``uvl_compact``, tag registered with it, mask
       switch in ``uvl_xmask`` if the tag starts an interval
     - ``seq_unload_t.sample``
   * - ``e``
     - shift pulse on both partition clocks
     - ``seq_occ_t.shift`` (one cycle ahead, for the gate latch)
   * - ``e+2``
     - ring steps and ``chain_si`` loads the bit for shift ``k+1``
     - ``seq_prpg_t.step``

For shift 0 of a window the ``step`` that prepares it falls in the capture
window of the previous window, at least two edges before ``e``. The ``step``
for shift ``k`` never falls on a shift edge or on the edge just before or
after it.

Load side and unload side
~~~~~~~~~~~~~~~~~~~~~~~~~

* ``uvl_store`` presents the oldest staged record as ``store_seq_t.head``
  while ``head_valid`` is high. It keeps it until ``seq_store_t.release_stage``,
  then presents the next one when it is complete and checked. A record that
  fails a check is never presented.
* At the start of window ``i*P`` (interval ``i``, and the first window of a
  retry) ``uvl_seq`` pulses ``seq_prpg_t.reseed`` with ``head.seed`` before the
  ``step`` of shift 0, latches ``head.capture`` for this interval's captures,
  and pulses ``seq_guard_t.load_commit`` (the guard checks ``head.index``
  against its own interval count).
* Later in the same window, at the start of its capture, it pulses
  ``seq_xmask_t.commit`` with ``head.mask`` (the shadow mask) and
  ``seq_guard_t.pending_load`` (the guard takes ``head.signature`` into its
  pending expected value), then ``seq_store_t.release_stage``.
* The unload-side switch is driven by the tag, not by the sequencer: on a
  ``sample`` whose tag has ``unload_valid``, ``pattern_first`` and
  ``slot_first``, ``uvl_xmask`` moves shadow to active and ``uvl_guard`` moves
  its pending expected signature to active. The data registered by that same
  ``sample`` is masked with the new mask.
* ``uvl_misr`` folds when ``compact_misr_t.valid`` and ``tag.unload_valid``.
  The fold with ``pattern_first`` and ``slot_first`` starts from zero. The
  fold with ``slot_last`` raises ``misr_guard_t.sig_valid`` with the tag, and
  the guard compares when ``tag.pattern_last`` is set.

This ordering holds for ``P = 1`` too: the switch for interval ``i-1`` happens
at the first sample of window ``i``, before the shadow load for interval ``i``
at that window's capture.

Isolation and clocks
~~~~~~~~~~~~~~~~~~~~

* ``seq_isol_t.entry`` is a level for the whole run. ``uvl_isol`` quiesces,
  clamps, asks ``uvl_occ`` for test clocks (``isol_occ_t.takeover``, answered
  by ``occ_isol_t.test_clocks``) and then raises ``isol_seq_t.entry_done``.
* ``uvl_isol`` drives the ``scan_en`` port from a flop whose input is
  ``seq_isol_t.scan_en``, so the port follows the sequencer with exactly one
  cycle of latency, and is forced low on exit and by the guard.
* ``seq_isol_t.exit`` (level) starts the exit sequence. During quiesce it
  means the Q-channel timeout exit (clamp, then handoff with ``q_reqn`` held
  low). ``seq_isol_t.cancel`` (level) before ``entry_done`` cancels the
  quiesce. ``isol_seq_t.exit_done`` or ``cancelled`` ends the run.
* ``isol_seq_t.pause`` is the droop pause. The sequencer holds before the
  next shift while it is high and never inside a capture train.
* ``guard_isol_t.force_safe`` enters the output flops of ``uvl_isol``
  (clamp, ``rh_req``, ``scan_en``, ``q_reqn``) and the gate enables of
  ``uvl_occ`` directly, so it works even when their state machines are broken.

Guard paths
~~~~~~~~~~~

Every reason to end a run early reaches the sequencer through
``guard_seq_t.exit_run``: an accepted ``ABORT``, a watchdog, a droop abort
reported by ``uvl_isol``, and every self-check. ``guard_seq_t.qch_timeout``
tells the sequencer to take the exit rather than the cancel when the run is
still quiescing. ``guard_seq_t.retry`` with ``retry_interval`` and
``guard_seq_t.stop`` carry the retry policy.

Top-up stream
~~~~~~~~~~~~~

A top-up interval injects ``C`` stream bits per shift slot of its windows 0
to ``D-1`` into the ring, through the decompressor that manufacturing mode
already has. The stream path runs through four units:

.. code-block:: text

   OTP ── uvl_store ── stream buffer (4 words, parity, last) ── head ──┐
             │                                                  pop    │
             └── word 12 ── uvl_seq ── stream_step, last, C ──► uvl_decomp
                    │          ▲                                 │ │
                    │          └──────── ready ──────────────────┘ │
                    └── own copy ──► uvl_guard ◄── word_done ──────┤
                                         ▲                         ▼
                                         └───── inject ────── uvl_prpg

* ``uvl_store`` checks word 12 when it reads it, reads the stream ahead
  into a buffer of four words with a parity bit and a last flag each, and
  gives stream reads the first place at the OTP port.
* ``uvl_seq`` decides a deterministic slot only when ``decomp_seq_t.ready``
  is high, and otherwise waits at the slot boundary as for a record. The
  stream step for a slot goes one cycle before the ring step that loads the
  slot's chain inputs, so ``uvl_prpg`` takes the injection exactly as in
  manufacturing mode.
* ``uvl_decomp`` unpacks the head word ``C`` bits at a time into its channel
  register, and tells the guard when it leaves a word.
* ``uvl_guard`` folds the injected bits per word against the word's parity
  (cause 22) and checks the amount injected against its own slot count and
  its own copy of word 12 (cause 23).

The sequencer flushes the buffer and the unpacker at every ``START``, retry
and re-run and at the first step of every exit, and the store reads a stream
from its base every time its record is read for a load.

Units
-----

.. include:: design/datapath.rst
.. include:: design/control.rst
.. include:: design/isol.rst
.. include:: design/store_access.rst
.. include:: design/guard.rst
.. include:: design/diag.rst
