uvl_isol
~~~~~~~~

``uvl_isol`` moves the partition between functional operation and test. It
quiesces the bus ports over Q-channel, clamps the partition outputs, asks
``uvl_occ`` for test clocks, drives ``scan_en`` during the windows and, at the
end of a run, hands the partition to the reset controller and back. It also
turns the droop warning into the shift pause or a droop abort. Everything is
one one-hot state machine (``isol_state_e``) on ``clk`` with a few flags and
counters around it.

Inputs and outputs
^^^^^^^^^^^^^^^^^^

The four asynchronous inputs that the unit uses (``q_acceptn``, ``q_deny``,
``rh_ack``, ``droop_warn``) each pass through a two-stage ``uvl_sync``, so the
state machine reacts to a change at the second ``clk`` edge after it is
captured. The synchronizers reset to the idle values of the signals
(``q_acceptn`` high, the others low).

The four isolation outputs are flops loaded from a decode of the next state,
so they change on the same edge as the state. ``guard_isol_t.force_safe``
enters the inputs of these flops directly and ``hold_quiesce`` enters the
``q_reqn`` flops, so a broken next-state decode cannot keep the partition out
of the safe state.

.. list-table::
   :header-rows: 1

   * - Output
     - Flop input
   * - ``q_reqn`` (every port)
     - low in every state from ``QUIESCE`` to ``UNCLAMP`` and in ``SAFE``,
       or when ``force_safe`` or ``hold_quiesce`` is high
   * - ``clamp_en``
     - high from ``CLAMP`` to ``RELEASE`` and in ``SAFE``, or ``force_safe``
   * - ``rh_req``
     - high in ``HANDOFF``, ``HANDBACK`` and ``SAFE``, or ``force_safe``
   * - ``scan_en``
     - ``seq_isol_t.scan_en`` when the next state is ``ACTIVE`` and
       ``force_safe`` is low, otherwise 0

With this decode ``scan_en`` follows the sequencer with exactly one cycle of
latency in ``ACTIVE`` and falls on the edge that leaves it, one cycle before
``rh_req`` can rise.

State machine
^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - State
     - Leaves when
     - Next
   * - ``IDLE``
     - ``entry`` with every port back in run / ``entry`` with ``exit`` or
       ``cancel``, or wait bound
     - ``QUIESCE`` / ``CANCEL_DONE``
   * - ``QUIESCE``
     - ``exit`` or wait bound / deny or ``cancel`` / every port accepted
     - ``SE_OFF`` / ``CANCEL_WAIT`` / ``CLAMP``
   * - ``CANCEL_WAIT``
     - ``exit`` or wait bound / every port answered within ``WDOG_QCH``
     - ``SE_OFF`` / ``CANCEL_RUN``
   * - ``CANCEL_RUN``
     - every port back in run, or wait bound
     - ``CANCEL_DONE``
   * - ``CLAMP``
     - one cycle (``exit`` or ``cancel`` goes to ``SE_OFF``)
     - ``TAKEOVER``
   * - ``TAKEOVER``
     - ``exit`` or ``cancel`` / ``occ_isol_t.test_clocks``
     - ``SE_OFF`` / ``ACTIVE``
   * - ``ACTIVE``
     - ``exit`` or ``cancel``
     - ``SE_OFF``
   * - ``SE_OFF``
     - one cycle
     - ``HANDOFF``
   * - ``HANDOFF``
     - ``rh_ack`` high
     - ``HANDBACK`` if the clocks were taken over, else ``RELEASE``
   * - ``HANDBACK``
     - ``occ_isol_t.functional_clocks``
     - ``RELEASE``
   * - ``RELEASE``
     - ``rh_ack`` low, or wait bound
     - ``UNCLAMP``
   * - ``UNCLAMP``
     - one cycle
     - ``WAKE``
   * - ``WAKE``
     - every port back in run, or wait bound
     - ``EXIT_DONE``
   * - ``EXIT_DONE``, ``CANCEL_DONE``
     - ``entry`` low
     - ``IDLE``
   * - ``SAFE``
     - never (until ``rst_n``)
     -

``force_safe`` takes every state to ``SAFE``. Every decode of the state,
next-state logic and wait bound included, reads ``state_decode``, which is the
state when it is one-hot and zero otherwise. A second hot bit on top of
``ACTIVE`` therefore cannot pass for ``IDLE`` and drop the clamp. A state
vector that is not one-hot takes the default branch:

* after every port has accepted (``accepted_q``), it goes to ``SE_OFF``, so
  ``clamp_en`` and the quiesce stay asserted, ``scan_en`` falls and
  ``rh_req`` rises one cycle later, and the exit runs to its end,
* before that, while busy, it goes to ``CANCEL_WAIT`` and the quiesce is
  cancelled as for any other fault in that phase,
* with no run, it goes to ``IDLE``.

The guard logs the broken state as a BIST fault (cause 11). Should
``rh_req`` still not rise, the guard's backstop forces the safe state
directly into the output flops.

A normal run goes ``IDLE``, ``QUIESCE``, ``CLAMP``, ``TAKEOVER``, ``ACTIVE``,
``SE_OFF``, ``HANDOFF``, ``HANDBACK``, ``RELEASE``, ``UNCLAMP``, ``WAKE``,
``EXIT_DONE``. Each isolation step therefore comes at least one cycle after
the previous one. From ``exit`` in ``ACTIVE`` to ``rh_req`` high takes two
cycles.

A port counts as answered when its synchronized ``q_acceptn`` is low or its
``q_deny`` is high, and as back in run when ``q_acceptn`` is high and
``q_deny`` is low. A deny is acted on by the unit itself, without waiting for
the sequencer's ``cancel``. The cancel raises ``q_reqn`` only after every
port has answered, because Q-channel does not allow a request to be
withdrawn.

``WAKE`` and ``CANCEL_RUN`` leave on their bound with a port that is still
out of run, so the next run can find a port in ``Q_EXIT`` (``q_acceptn``
still low) or ``Q_CONTINUE`` (``q_deny`` still high). Lowering ``q_reqn``
then would break the protocol, and the port's old ``q_acceptn`` low would
pass for an accept of the new request. We therefore leave ``IDLE`` for
``QUIESCE`` only once the synchronizers show every port back in run. With
the ports in run that is the first cycle of ``entry``, so the request comes
one edge after the entry request, as it always did. The check needs no
answer age: ``q_reqn`` is high throughout, so a port that the synchronizers
show in run is still in run, and after ``rst_n`` they hold the run values,
which is right for a partition that is reset with the block. A run that ends
during this ready wait goes to ``CANCEL_DONE`` with nothing requested, and
the sequencer sees ``cancelled`` as after a quiesce cancel.

Design choices
^^^^^^^^^^^^^^

* ``exit`` before every port has accepted is the Q-channel timeout exit. We
  go through ``SE_OFF``, where ``clamp_en`` rises, and then ``HANDOFF``.
  ``q_reqn`` stays low until ``WAKE``, well after ``rh_ack`` has been seen.
* A ``cancel`` that arrives after every port has accepted (the sequencer had
  not yet seen ``entry_done``) is handled as an exit, because the partition is
  already clamped. The run then ends with ``exit_done``, not ``cancelled``.
* A run that ends during the takeover drops the request at once and takes
  the exit, which asks for the clocks back in ``HANDBACK``. ``uvl_occ``
  accepts a handback in every state of its handover, so a takeover that never
  completes (no ``clk_b`` toggle, say) cannot hold up the exit. A run that
  never asked for the clocks skips ``HANDBACK``.
* ``exit`` and ``cancel`` are levels that the sequencer holds until the run
  ends. In ``HANDOFF`` and later they are ignored, so a repeated or held
  request is harmless.
* ``exit_done`` and ``cancelled`` are levels held until the sequencer drops
  ``entry``. A start can therefore never be taken from a stale ``entry``.
  ``entry_done`` is high in ``ACTIVE`` only. All three are held low while
  ``force_safe`` is high.
* ``WAKE`` waits for every port to be back in run, not only for ``q_acceptn``
  high. A port that denied in a timeout exit still has ``q_deny`` high when
  ``q_reqn`` rises, and a new request before it drops would break the
  Q-channel protocol.
* The ready wait is ``IDLE`` with ``entry`` high rather than a state of its
  own. Nothing is requested or clamped in it, ``busy`` stays low, and a state
  vector that is not one-hot there goes back to ``IDLE`` through the default
  branch and keeps waiting, where a busy state would cancel a quiesce that
  was never requested. The state vector also keeps its 16 bits.

Wait bounds
^^^^^^^^^^^

The guard owns the watchdogs and logs the timeouts from ``qch_wait`` and
``ack_wait``. The specification also requires a missing ``rh_ack`` fall or a
missing wake-up to be logged and the sequence to go on to its end, and a
sequencer that holds ``cancel`` must not leave the unit waiting for a port
that never answers. We therefore keep one 17-bit counter that bounds the
waits in the ready wait, ``QUIESCE``, ``CANCEL_WAIT``, ``CANCEL_RUN``,
``WAKE`` (``WDOG_QCH``) and ``RELEASE`` (``WDOG_RESET``). In the ready wait
it counts from the cycle in which ``ready_wait`` rises, which is how the
answer wait counts from ``qch_wait``. The bound is 16 cycles longer than the
watchdog, so the guard always sees its timeout first and the unit only moves
on afterwards. The counter restarts at every state change except ``QUIESCE``
to ``CANCEL_WAIT``, because the guard's watchdog runs on across that step and
the answer wait of one ``q_reqn`` edge must have one bound. Had we restarted
it there, a deny 150 cycles into a 200-cycle wait with a silent port would
have left the exit to the guard's backstop.

Between the guard's timeout and our own bound the two disagree for 16 cycles.
``CANCEL_WAIT`` therefore takes no answer once the counter has reached
``WDOG_QCH``, which is exactly the cycle from which the guard's watchdog can
have expired (it registers ``qch_wait`` once and counts ``WDOG_QCH`` cycles).
A logged timeout of the answer wait then always ends in the exit, and the
backstop, which counts only a timeout seen between the first rise and the
first fall of ``qch_wait``, never meets a cancel that it would force safe.
``top/deny_answer_at_bound`` sweeps the last accept across that cycle. ``HANDOFF`` and
``HANDBACK`` have no bound: a missing ``rh_ack`` rise leaves the partition
quiesced, clamped and with ``rh_req`` high, which is the safe state, and
releasing it without functional clocks would leave it in test mode.

The ready wait likewise takes no port back once the counter has reached
``WDOG_QCH``, so a logged timeout of the ready wait always ends in
``CANCEL_DONE`` with ``q_reqn`` still high, and the backstop, which has seen
no ``qch_wait`` in that run, leaves it alone. The guard times both waits on one Q-channel timer, which
restarts when ``qch_wait`` rises during the ready wait, so the answer wait
still has its full ``WDOG_QCH`` from the ``q_reqn`` fall.

.. list-table::
   :header-rows: 1

   * - Guard signal
     - High
   * - ``qch_wait``
     - in ``QUIESCE`` and ``CANCEL_WAIT``, and in ``CANCEL_RUN`` and ``WAKE``
       from their second cycle, so the guard restarts its Q-channel
       watchdog for the wake-up
   * - ``ready_wait``
     - in ``IDLE`` with ``entry`` high from the second cycle, that is while
       the unit waits for the ports before the request
   * - ``ack_wait``
     - in ``HANDOFF``, ``RELEASE``, and in ``SAFE`` while ``rh_ack`` is low
   * - ``all_accepted``
     - from ``CLAMP`` until the unit is idle again
   * - ``handoff_request``
     - equal to ``rh_req``
   * - ``busy``
     - in every state but ``IDLE``, and while ``force_safe`` is high
   * - ``denied``
     - from a deny seen during the quiesce until idle
   * - ``cancelled``, ``pause``, ``droop_abort``
     - as the same fields of ``isol_seq_t``

Droop
^^^^^

The droop logic works only while ``seq_isol_t.windows`` is high. Let ``w`` be
the synchronized warning. In BIST mode ``pause`` rises at the edge where ``w``
is first seen high and falls at the edge that sees ``w`` low for the
``DROOP.RESUME``-th consecutive cycle. A resume delay of 0 behaves as 1. A
down-counter loaded with ``DROOP.RESUME`` while ``w`` is high does the
counting. A second down-counter, loaded with ``DROOP.LIMIT`` while there is no
pause, raises ``droop_abort`` at the edge that ends the ``LIMIT``-th cycle of
one pause. In manufacturing mode ``w`` high raises ``droop_abort`` at once and
``pause`` stays low. ``droop_abort`` is held until the unit is idle again, and
``pause`` falls when ``windows`` falls.

Known limits
^^^^^^^^^^^^

* ``q_active`` is accepted and unused. The block only ever asks a port to
  quiesce, so a port's wish to leave quiesce has nothing to start here.
* The unit test holds the OCC to a level handshake (``test_clocks`` and
  ``functional_clocks`` stay high once reached). A pulse answer also works as
  long as it comes while the request is high.

Verification
^^^^^^^^^^^^

``dv/unit/isol`` runs three copies of the unit with one, two and three ports
side by side, each with behavioural Q-channel ports (accept, deny, no answer,
a port that never returns to run, random latencies), a reset controller
(random latency, no rise, no fall), an OCC, a sequencer and the guard's
Q-channel watchdog. Each run is logged as event cycles and checked at its end
against the order of the interface specification (sections Isolation and
Droop). Every run checks that ``q_reqn`` falls only once every port is back
in run, and within three cycles of that or one cycle of the entry request,
whichever is later. A run that never requests must end as cancelled with no
clamp, handoff or takeover, on an abort, after ``WDOG_QCH`` on the guard's
timeout or on the unit's own bound. The pause and the droop abort are
compared every cycle with a model of the synchronizer and the two delays.
Directed cases cover an entry in the first cycle after reset, deny on one
port, aborts in and around the quiesce, both kinds of Q-channel timeout, a
deny or abort late in the answer wait with a silent port, a last accept
swept across ``WDOG_QCH`` after a deny, a port that returns to run after the
wake or cancel bound (within the next run's ``WDOG_QCH``, or past it with the
guard's timeout, the unit's own bound or an abort ending the next run),
``rh_ack`` that never rises or falls,
``hold_quiesce``, ``force_safe`` entered from every state, ``force_safe`` with
the next-state logic forced stuck, droop in both modes, and ``rst_n`` in mid
sequence. 600 random runs per copy follow, one in eight with a port that
takes one to four times ``WDOG_QCH`` to return to run, so that the next run
meets it. ``uvl_isol_check`` is bound to the
unit and checks the isolation order (``scan_en`` only while clamped and
quiesced, ``clamp_en`` only while quiesced unless ``force_safe``, ``rh_req``
only after ``clamp_en`` and after ``scan_en`` has fallen), one-hot state, the
cancel rule, the answer-wait bound from the ``q_reqn`` fall, no cancel after
``WDOG_QCH`` cycles of answer wait, ``q_reqn`` falling only on ports that the
synchronizers show back in run, the ready-wait bound and no request after
``WDOG_QCH`` cycles of ready wait, and the guard overrides. The isolation
proof (``make formal-isol``) asserts the same three points of the ready
wait on free Q-channel ports.
