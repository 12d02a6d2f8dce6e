Guard
~~~~~

``uvl_guard`` decides whether a run passed. It compares each interval
signature, counts what the run really did, watches every wait, checks the
health of the other units, applies the retry policy and keeps the sticky log
with the dual-rail error. It also orders the diagnostic re-run of a failing
interval. Every reason to end a run early leaves through
``guard_seq_t.exit_run``, and the guard has its own path to the safe state in
case the normal exit does not come. The unit has no state machine. It is a set
of small pipelines and flags, each at most one 16-bit add or one 64-bit
reduction deep per stage.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``uvl_guard_compare``
     - expected signature registers and the two compare trees
   * - ``uvl_guard_count``
     - shift, capture, compare and record-index counts, configuration pair,
       commit edges of the test-point word
   * - ``uvl_guard_stimulus``
     - low-toggle selection and capture trains, inside ``uvl_guard_count``
   * - ``uvl_guard_stream``
     - top-up stream fold and length checks, inside ``uvl_guard_count``
   * - ``uvl_guard_watchdog``
     - four watchdogs, each a ``uvl_guard_timer``
   * - ``uvl_guard_health``
     - one-hot states, PRPG and MISR parity, ``clk_b`` phase, OTP errors,
       test points, run status, running with both units idle
   * - ``uvl_guard_log``
     - run tracking, retry policy, diagnostic re-run order, classification,
       log, first form of the run record, bit 3 of ``RESULT``
   * - ``uvl_guard_rail``
     - one error rail (cause flops, reduction and error flop), instantiated
       twice
   * - ``uvl_guard_shadow``
     - second copy of the cause path for rail B, the cross-check of the two
       copies, second form of the run record, bits [2:0] of ``RESULT``
   * - ``uvl_guard_clear``
     - ``LOG_CLEAR`` filter, one in the log, one in each rail and one in the
       second copy
   * - ``uvl_guard_backstop``
     - own path to ``force_safe`` and ``hold_quiesce``, the arm that masks
       ``LOG_CLEAR``, and the guard's term of the run lock

Signature compare
^^^^^^^^^^^^^^^^^

The expected signature is held twice, once true and once complemented, and
each copy has a pending and an active register. ``pending_load`` loads
``head.signature`` and, separately, its complement. A ``sample`` whose tag has
``unload_valid``, ``pattern_first`` and ``slot_first`` moves both pending
copies to active, in the same cycle as ``uvl_xmask`` switches its mask.

The compare runs on ``sig_valid`` with ``pattern_last``:

.. list-table::
   :header-rows: 1

   * - Stage
     - Tree A
     - Tree B
   * - 1
     - eight 8-bit equalities of the signature against the true active copy
     - eight 8-bit mismatch ORs of the complemented signature against the
       complemented active copy
   * - 2
     - AND of the chunks into rail flop A (pass)
     - OR of the chunks into rail flop B (fail)
   * - 3
     - class path A, sets ``safe_err_p``
     - class path B, clears ``safe_err_n``

Tree A's stages load on the compare valid. Tree B's stages load in every
cycle, so that its root does not depend on tree A's valid, and the compare
valid is kept twice (see `Second copy of the cause path`_). Stage 1 reads the
MISR output flops directly, so there is no copy of the expected value per
compare. This is safe because the next active switch comes
at the first sample after the capture window, at least two edges after stage 1
has loaded (the bound checker asserts it). In stage 3 the rails must disagree:
A pass with B not failing is a pass, A failing with B failing is a mismatch,
and anything else is a rails fault (cause 16). A single stuck node on either
tree or either class path therefore turns a mismatch into a BIST fault, never
into a pass. Each class path ends in its own rail module (see `Error rails`_).

The compare stages also carry the tag's ``diag`` bit and a no-table flag.
The flag is loaded at ``pending_load`` from ``head.diag_addr == 0`` and
switched to active together with the expected signature, because by the time
interval ``i`` is compared ``head`` may already hold the record of ``i+1``.

Counts
^^^^^^

Every length comes from the complemented configuration copy. The true copy
is only compared with it, every cycle, whether a run is active or not
(cause 15).

.. list-table::
   :header-rows: 1

   * - Count
     - Reset at
     - Checked at
     - Must equal
   * - shift pulses
     - run start, ``capture_start``, first commit of a retry
     - ``capture_start`` and ``flush_done``
     - ``L``
   * - captures
     - run start, every ``load_commit``
     - every ``load_commit`` except the first of a run or retry, and
       ``flush_done``
     - ``P``
   * - record commits
     - run start, set to the retried interval by a retry
     - every ``load_commit``, against ``head.index``
     - the index (cause 10), and ``I`` at run end
   * - compares
     - run start, set to the retried interval by a retry
     - every compare, against ``tag.interval``, and run end
     - the tag interval, and ``I`` at run end
   * - retry and re-run orders
     - run start
     - every order
     - at most ``4 * I``
   * - retry and re-run orders of one interval
     - run start, an order of another interval
     - every order
     - at most ``RETRY_LIMIT``, plus 1 with ``DIAG_EN``

A run that ends without a ``flush_done`` and without an exit or stop is a
count fault too. So is a window, interval or manufacturing run that goes on
past its length: the shift pulse after the ``L``-th of a window, the capture
after the ``P``-th of a BIST interval, and a manufacturing wrap after the
``I``-th are caught as they happen. The checks at the capture, commit and
flush would never come if a sequencer counter stopped short of its last
value, and the progress watchdog stays quiet because every shift is
progress. With bit 3 of the sequencer's shift counter stuck at 0 and ``L`` at
12, say, the first window would shift for ever with the partition clamped.
Instead the 13th shift pulse is a count fault and the exit follows three
cycles later. Checks stop once ``exit_run`` or ``stop`` is raised, because
the sequencer then cuts its window short. A retry cuts a window short as well,
so the shift count is dropped at the retry's first commit. All count faults
are cause 14 except the index.

An interval can take at most ``RETRY_LIMIT`` (3 or less) retries and one
diagnostic re-run, so a run never orders more than ``4 * I`` of them. These
bounds catch a retry count in the log that has lost a bit. With
``RETRY_LIMIT`` at 2 and bit 1 of interval 0's count stuck at 0, a
permanently failing interval would otherwise be retried forever with the
partition clamped, and the progress watchdog would never fire.

The run bound alone is too loose for that case. With ``RETRY_LIMIT`` at 1, a
stuck partition flop in interval 0 and bit 0 of interval 0's count stuck at 0
(in its flop or in the read of the retry policy), a 16-interval run of 256
patterns would retry interval 0 65 times, about 13 million cycles with the
partition clamped and no handoff, before the run bound fires. So we also
count the orders of the interval being retried, apart from the log's counts.
The orders of one interval always come back to back, because a retry never
goes back to an earlier interval, so the count restarts at an order for
another interval. The order after the ``RETRY_LIMIT`` retries and the re-run
that ``DIAG_EN`` allows is a count fault, and the exit follows two cycles
later. In the example above that is the second order.

The record index closes the stuck-address case. If bit 3 of the sequencer's
record index is stuck at 0 in a 16-interval run, interval 8 commits record 0,
whose index matches the request, but our own commit count says 8 and the run
exits as a BIST fault at that commit.

A manufacturing run has no records and no compares. The shifts are still
checked per window, and since no commit marks the intervals, the capture count
wraps at ``P`` and each wrap counts as one interval. At ``flush_done`` the
run must have wrapped exactly ``I`` times with no capture left over, which
together with the shift checks pins the run to ``(I*P + 1) * L`` shifts. The
eight sync and eight warm-up slots ahead of the first window carry no shift,
so they do not disturb the count. For example, a run of 2 intervals of 3
patterns must see 6 captures, and a seventh window with its capture leaves one
capture over at the flush.

Low-toggle selection and capture trains
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A fault-free run never shows a wrong held group or a wrong train, so faults
in the sequencer's selector, share, hold pipeline and capture setting stay
hidden unless they happen to change a signature. ``uvl_guard_stimulus``
checks both against our own copies. Both checks register their inputs once
and compare in the next stage straight into a sticky error flop with a
complemented twin, and they add their cause to cause 15 (selection) and
cause 14 (train) in both copies of the cause path. The errors hold until
``rst_n``, so a ``LOG_CLEAR`` logs the cause again, the error pair stays at
``(1, 0)`` through it (see `Error rails`_) and ``START`` stays blocked.

For the selection we keep our own 8-bit selector and share, both
complemented. At a record commit (``load_commit``, in the same cycle as
its window's ``window_start``) the selector loads ``0x80 | i``, where ``i``
is our own commit count, which a retry sets back to the retried interval,
and the share loads the record's ``low_toggle``.
Every other ``window_start`` steps the selector, and a pattern count from
the commit tells the load windows from the flush window. One stage later we
register the held groups, ``n`` consecutive groups from the selector's low
three bits. Every ring step (``seq_prpg_t.step``) compares the
``hold_groups`` that ``uvl_prpg`` receives with the expected value. That is
our selection for every step of a BIST load window except its last one, and
zero for the last one, for the step right after a reseed, in the flush
window and in manufacturing mode. The window's steps are counted from
``window_start`` against ``L`` from the complemented configuration. For
example, pattern 0 of interval 1 with a share of 3 has the selector
``0x81`` and holds groups 1 to 3. A sequencer selection bit stuck at 1 on
group 0 shows at that window's next held step, and the exit follows two
cycles later.

For the trains we count the capture pulses per domain from each
``capture_start`` and note the cycle of each domain's first pulse. The
expected setting is the record's ``capture`` at each record commit in BIST
mode and ``CAPTURE`` in manufacturing mode, kept complemented, and each
train takes the setting in force at its start, because the next interval's
commit arrives before the train is checked. A train is checked at the first
shift pulse or capture start after it, as long as the run has no exit or
stop order. It must have ``PULSES_A_M1 + 1`` A pulses and
``PULSES_B_M1 + 1`` B pulses. With B first, the first A pulse comes exactly
``STAGGER`` edges after the first B pulse. With A first, the first B pulse
comes ``STAGGER`` or ``STAGGER + 1`` edges after the first A pulse, because
B pulses sit on B edges only. The next shift comes at least ``K + 1`` edges
after the last pulse, so a complete train has been counted in full when it
is checked. A train that an abort, a droop abort or the exit cuts short is
followed by no shift in its run, and the next ``START`` drops it, so it is
never flagged. A train completed just before a stop is not checked either.
For example, a setting of two A pulses, one B pulse and a stagger of 2 whose
sequencer copy holds ``PULSES_B_M1`` at 1 gives a train with two B pulses,
which is cause 14 at the next window's first shift.

Top-up streams
^^^^^^^^^^^^^^

Each stream bit enters the ring on two bits (``8c`` and ``8c+4``), so the
ring's parity prediction cannot see a wrong injected bit, and a fault in the
stream buffer, the unpacker or the injection register would otherwise end as
a wrong fail of the partition. ``uvl_guard_stream`` checks the stream path
with the parity bit that each word carries from the decoder, and checks the
amount injected against its own count of the slots.

The guard works from its own copy of word 12. ``uvl_store`` keeps a second
copy of each stage's word 12 in its own flops, loaded from the same decoded
word, and presents it on ``store_guard_record.topup``. The sequencer and the
stream reader use the other copy. ``uvl_guard_count`` takes ``D``, ``C`` and
``STREAM_LEN`` from it at each record commit, and a run start sets it back to
a pseudo-random interval. A stuck bit of ``D`` in the sequencer's copy
therefore shows up as an injection that the guard does not expect, or one
that it misses.

The fold registers ``decomp_prpg_t.valid`` and bits ``8c`` of the injection
for one cycle. In BIST mode every injection adds the XOR of channels 0 to
``C-1`` to a running bit, and the slice that carries ``word_done`` compares
the result with the word's parity bit and starts the next word from zero. A
difference is cause 22. With ``C = 2``, for example, a word is left after 32
slots, and the fold of its 64 injected bits must equal the parity of the 64
corrected bits. A partial last word works only because its left-over bits are
0, which the store checks when it reads the word. A 1 on any of channels
``C`` to 7 in an injection is cause 22 as well, because those bits are in no
word's parity and nothing else would see them.

The fold is armed at each record commit, where the stream starts again at
its base, and disarmed by every flush, a run start, a retry start, the exit
order and the run's end. A disarmed fold is clear and compares nothing. A
slice still in flight when the unpacker drops its word is then never compared
against a fold that was cleared under it, but the words between a flush in
the middle of an attempt and the next commit are not compared at all.

Cause 23 has three checks, all against our own count of shifts and
patterns:

* an injection into a shift slot that our registered view does not show as
  deterministic, checked two cycles after the injection (the next slot is
  deterministic while the pattern count is below ``D``, or below ``D-1``
  once the window has had its ``L`` shifts);
* a shift of a deterministic slot with no injection since the shift before;
* at the last shift of window ``D-1``, a count of words entered in the
  attempt other than ``STREAM_LEN``, a word still open, or a last word left
  without the last flag.

A word enters with its first injected slice and is left at ``word_done``,
which can come with that same slice. A record commit starts the count from
zero, so each attempt is counted alone.

Both errors are set in one cycle only, so both are kept until ``rst_n``,
true and complemented, and feed both copies of the cause path. After such a
fault a ``LOG_CLEAR`` logs the cause again, the error pair stays set and
``START`` stays blocked until the reset. The low-toggle check expects no held
group in a top-up interval, whatever its ``LOW_TOGGLE`` field says, so a
held group there is cause 15.

A stream wait needs no input of its own at the watchdogs. While a read is
outstanding the OTP wait holds the progress and pulse timers and
``WDOG_OTP`` bounds the read. With no read outstanding nothing holds them,
so a stream that has run out ends as a progress timeout (cause 7) within
``WDOG_PROGRESS`` cycles, or within the pulse timer's 1024 cycles when that
is shorter. ``seq_guard_t.stream_wait``
is not a droop pause, so ``DROOP.LIMIT`` never counts it.

Watchdogs
^^^^^^^^^

Each timer counts while its registered wait is in force and returns to zero
when the wait ends, so every wait starts from zero. A wait that lasts more
than the register's value in cycles fires one strobe. A wait of exactly the
register's value is therefore still within the limit. The cause reaches the
log and ``exit_run`` within three cycles of the limit being passed.

.. list-table::
   :header-rows: 1

   * - Timer
     - Runs while
     - Register
     - Cause
   * - Q-channel
     - ``isol_guard_t.qch_wait`` or ``ready_wait``, restarted when
       ``qch_wait`` rises during ``ready_wait``
     - ``WDOG_QCH``
     - 4, also raises ``qch_timeout``
   * - OTP
     - ``store_guard_t.otp_wait``, restarted by every read issued and by
       every ``START``
     - ``WDOG_OTP``
     - 5
   * - reset acknowledge
     - ``isol_guard_t.ack_wait``
     - ``WDOG_RESET``
     - 6
   * - progress
     - a run is active (from ``START`` or ``run_active``), held while one of
       the waits above or a droop pause is in force, restarted by every
       ``progress`` strobe
     - ``WDOG_PROGRESS``
     - 7
   * - pulse
     - every port has accepted and no flush, exit or stop has been seen, held
       like the progress timer, restarted by a shift pulse or capture start
       from ``uvl_occ``
     - ``GUARD_PULSE_CYCLES`` (1024)
     - 7

The OTP port has no tag, so ``uvl_store`` keeps a read outstanding until it
is answered, also past the end of the run that issued it, and the next run
issues nothing until then. That wait is the new run's, so the OTP timer
restarts at ``START`` as well. Without the restart, a read that had already
timed out in the run before would leave the new run waiting with no bound at
all, because a timer fires once per wait and the OTP wait holds the progress
and pulse timers. An OTP that never answers therefore ends every later run
with cause 5, ``WDOG_OTP`` cycles after its ``START``, and a read answered
within ``WDOG_OTP`` of its own request is never a timeout of the next run,
whose bound starts later.

The ready wait of ``uvl_isol`` (every port back in run before ``q_reqn``
falls) shares the Q-channel timer with the answer wait that follows it. The
two are back to back, so the timer restarts in the cycle in which it sees
``qch_wait`` rise while its registered ``ready_wait`` is still high, and the
answer wait keeps its full bound from the ``q_reqn`` fall. The ready wait
holds the progress and pulse timers like the other Q-channel waits. Its
timeout is cause 4 with ``qch_timeout``, and the run ends in a cancel with
nothing requested.

The pulse timer covers a sequencer that keeps raising ``progress`` without
issuing pulses, for example one whose state toggles between two window
states while the partition sits clamped with ``scan_en`` high. It counts from
``uvl_occ``'s own pulse events, which the sequencer cannot fake. Its limit is
fixed, because the longest pulse-free stretch of a healthy run is known: the
64 cycles of the manufacturing prelude, the settle, or a record or table wait,
in which the OTP wait holds the timer except for one cycle per read.

The progress timer is the exception to the restart rule. A wait with its own
limit holds it without clearing it, because a stall that an OTP read splits
in two is still one stall of the run. For example, with ``WDOG_PROGRESS`` at
45, 20 quiet cycles, an OTP read and 26 more quiet cycles time out. The
sequencer raises ``progress`` on every shift, capture strobe and state
change, and in manufacturing mode on every sync and warm-up slot, which shift
nothing. A window that waits for override entries or a diagnostic word sees
one counted cycle per read, between the answer and the next request, so a
wait of ``n`` reads needs ``WDOG_PROGRESS`` above ``n``. The largest such wait
is a record (12 words), 16 override words and a diagnostic word, 29 reads,
well below the smallest accepted ``WDOG_PROGRESS`` of 64.

Health checks
^^^^^^^^^^^^^

The four state vectors, the PRPG parity pair, the MISR parity error (which
also carries the compactor's parity checks), the phase error and the OTP
error flags are registered once and checked in the next stage. These run at
all times, because a broken encoding or a lost ``clk_b`` phase matters to a
partition in functional use as well.

Test points
^^^^^^^^^^^

The health checks also watch ``tp_en``, so that a stuck bit is a BIST fault
and never a silent change of the capture. We keep our own complemented copy
of the committed word. It loads at the commit edge that ``uvl_guard_count``
places (below), from ``head.tp_word`` of the store's record in BIST mode and
from ``TP_ENABLE`` in manufacturing mode, and it is cleared when the run
leaves its windows and when the backstop forces the safe state. The windows,
as the guard sees them, are the sequencer's settle, record, shift, capture,
drain and halt states while the isolation unit is in its active state.

Inside the windows the port must equal the copy. In the commit cycle the port
already shows the new word, so that cycle compares with the source itself.
Outside the windows the port must be zero. Either fault is cause 19 in both
copies of the cause path, three cycles after the port showed the word, and a
run takes the exit as for any other BIST fault. Outside a run it is logged as
a BIST fault with no exit, like the other health checks.

The copy does not use the sequencer's ``tp_commit`` strobe, because a fault
that drops the commit (``tp_apply`` or ``tp_pending_q`` stuck at 0 in
``uvl_seq``) drops the strobe and the change of ``tp_en`` together. With a
copy that followed the strobe, the port and the copy would both keep the
word before, and the fault would show only as a failing signature, so a good
part would be binned as failing. With our own edge the copy takes the new
word and the port does not, which is cause 19 unless the two words are equal.
A commit edge loads the copy only if the sequencer was still in one of its
window states other than halt in the cycle that the edge describes, because
the sequencer takes no word once it has taken an exit order. An ``ABORT`` that
meets a commit edge and is taken first therefore leaves the port and the copy
on the word before.

For example, take ``tp_en[5]`` stuck at 1 in a BIST run. The first interval
whose word has bit 5 clear raises cause 19 at its commit. If every word has
bit 5 set, the fault shows in the first exit cycle, where the sequencer has
dropped the word and the port still reads ``0x0020``. The sequencer also
clears ``tp_en`` one edge after ``force_safe``, without waiting for its own
exit, and the copy clears on the same edge, so a sequencer that never reaches
its exit still leaves a partition with no test point enabled.

The port may also change only at three edges: the commit edge of an
interval's first window, the exit's first step and the edge at which the
sequencer drops the word after ``force_safe``. A change at any other edge is
cause 19 as well, even with the right word. The commit strobe cannot place the
commit edge, because a sequencer fault that moves the change moves the strobe
with it. ``uvl_guard_count`` therefore places the commit edges itself, as the
registered shift pulses of ``uvl_occ`` that open an interval's first window,
and the same edges load the copy above:

* A run starts with window 0 of interval 0, and the first shift pulse after
  ``START`` or after a ``capture_start`` of ``uvl_occ`` opens a window.
* Each ``capture_start`` counts one window, and ``P`` windows (from the
  complemented copy) make one interval. Window 0 of intervals 0 to ``I - 1``
  is a commit window. Window 0 of interval ``I`` is the flush window, which
  keeps the last word.
* A retry or re-run is taken from our own order. The sequencer takes it at its
  next slot boundary, and the slot it decided before can still shift, so the
  abandoned window's pulses are placed as above (a retry order that meets a
  commit edge may come before or after it). Once our order is open, the
  sequencer's ``retry_start`` marks the end of the abandoned window, and the
  next shift pulse opens window 0 of the retried interval, which is a commit
  window again. ``retry_start`` alone moves no change: a stray one only lets
  the next shift pulse after our order pass, and a lost one makes the retry's
  real commit a fault.

The exit edge is the one at which the registered sequencer state leaves the
window and halt states, which is where the sequencer's word flop clears, and
the safe edge is the one after the first ``force_safe`` cycle. In a run
without faults the word therefore changes only at edges that we allow, with
retries, re-runs, record and override waits, droop pauses (which hold back a
slot decision, never a decided shift), a manufacturing run (which commits the
same ``TP_ENABLE`` at every interval) and an abort between launch and capture
(no shift follows, the word is dropped at the exit's first step). The change
is registered with the port, so the fault is cause 19 in both copies three
cycles after the port showed it, like a wrong word, and ``exit_run`` rises
with the log.

A change happens at one edge, so once the port has settled nothing would show
the fault again. Its error is therefore kept in a flop of its own, with a
complemented twin, until ``rst_n``, like the run status check below. A
``LOG_CLEAR`` logs cause 19 again, the error pair stays at ``(1, 0)`` and
``START`` stays blocked. The word and ``tp_mode`` checks are not held,
because they report for as long as the port is wrong.

For example, a sequencer whose commit comes at the last capture slot of the
interval before, with the right word, changes the port in a cycle with no
shift pulse, and cause 19 is logged three cycles later. One that commits at
the second shift of the window fails at that shift, because only the first
shift pulse after a capture counts. A commit in the flush window fails
because our interval count has reached ``I``.

``tp_mode`` is checked beside the word. We register it with the clock
controller's state and compare it with "the state is TEST or CAPTURE" in every
cycle, in a run or not. uvl_occ loads both flops from the same next state, so
any difference is a broken flop or net, and it is cause 19 with the same
latency as a bad word. With ``tp_mode`` stuck at 0, the first cycle in TEST
raises it, before a capture could turn the missing test points into a
partition fail. Stuck at 1 while the clocks are functional, it is logged
outside a run and blocks ``START``, and it comes back after every
``LOG_CLEAR`` until the fault is gone.

Run status
^^^^^^^^^^

The sequencer reports its run to the register file on
``seq_access_status.run_active`` and ``seq_access_status.isol_busy``, which
lock the configuration and refuse ``START``. Each is a flop that loads "next
state not idle" at the edge that loads the state register, so in a healthy
block both equal "state not idle" in every cycle. ``uvl_guard_health``
registers both bits with ``seq_guard_state`` and compares each with "state
other than ``SEQ_IDLE``" in every cycle, in a run and outside it. A state
with an extra hot bit is compared as the value it holds, so an upset that
adds the idle bit to a window state is cause 11 alone, while one that adds a
bit to the idle state, which the sequencer still reports as idle, is cause 11
and cause 20. A difference is cause
20 in both copies of the cause path, three cycles after the faulty cycle, and
in a run ``exit_run`` follows with the log, so ``rh_req`` comes as for an abort
at the same point. For example, the self-fault campaign's ``entry_q`` into
``seq_access_status`` stuck at 1 no longer leaves the block refusing every
write with no error: with no run it is logged as a BIST fault with cause 20
and the error pair set, no exit and no forced state.

The error flop and its complemented twin hold until ``rst_n``, like the
train and selection checks. A report that fails only in a run (stuck at 0,
say) matches the state again once the run has ended, and ``LOG_CLEAR`` would
otherwise let the next ``START`` run a block whose run lock is broken. After
the fault ``LOG_CLEAR`` logs cause 20 again and ``START`` stays blocked until
the reset.

Classification and retry
^^^^^^^^^^^^^^^^^^^^^^^^

A run is tracked from an accepted ``START`` until ``run_active`` is seen low
after having been high. ``RESULT`` reads running during that time and for one
more cycle, which lets the end-of-run count check reach the cause register
first. A sequencer with a broken state can keep ``run_active`` high after the
isolation unit has finished the handoff. The isolation unit then waits in its
exit-done state for the entry request to fall. Once the isolation unit has
been busy in the run, we therefore also end the run when it has been idle, or
in its exit-done or cancel-done state, for ``GUARD_RELEASE_CYCLES`` (16)
cycles with ``run_active`` still high, and log cause 14. A healthy sequencer
drops ``run_active`` one or two cycles after the isolation unit reports the
end of the exit.

On a mismatch of interval ``i``, if the retries used by ``i`` are below
``RETRY_LIMIT`` and no exit or stop is in force, the guard pulses
``retry`` for one cycle with ``retry_interval = i`` and counts the retry.
Otherwise the interval is logged as fail, and ``stop`` is raised and held for
the rest of the run if ``STOP_ON_FAIL`` is set. A matching compare logs pass,
or intermittent when the interval has used a retry.

From the retry order until the retry's first record commit, compares are
neither counted nor classified. The sequencer takes the retry at its next slot
boundary, so the window it abandons can still finish an unload. With ``P = 1``
and ``L = 1`` that unload is a whole interval: a retry of interval 2 ordered
in the capture of the window that unloaded it can meet the one-slot window
that unloads interval 3, and its compare arrives a few cycles after
``retry_start``. The retry replays interval 3 anyway, and the retry's first
commit needs a full record read, which takes longer than the compare
pipeline.

Diagnostic re-run
^^^^^^^^^^^^^^^^^

With ``DIAG_EN`` set, a final fail of interval ``i`` (retries used up, no
exit or stop in force) is sent back to the sequencer as a retry with
``retry_diag`` set and ``retry_interval = i``. If the interval's no-table flag
is set there is no re-run, and ``guard_diag_t.no_table`` pulses with the
interval for ``uvl_diag`` to log it in ``DIAG_RUN.NO_TABLE``.

The re-run is a retry for everything that counts: the retry-in-flight flag,
the shift, capture, commit and compare counts, and the abort kept aside after
the flush all treat it exactly as they treat a retry. It differs in the log.
From the order until the re-run ends, compares are seen but not classified,
so the class, retry count, ``SIG_*``, cause 0 and the rails check are left as
the normal pass set them. The re-run ends at the first compare seen after its
first record commit, which is the compare of its last pattern. Compares whose tag has ``diag`` set are ignored as well, so a
sequencer that drops the tag bit cannot turn the re-run into an intermittent
interval, and one that sets it wrongly leaves intervals unclassified, which
the end-of-run check reports as cause 14.

With ``STOP_ON_FAIL``, ``stop`` is raised at the end of the re-run instead of
at the fail, so the run stops after the re-run's last unload. An abort, BIST
fault or droop pause during the re-run acts as in any window, and the
interval keeps its fail class.

In manufacturing mode nothing is compared. The MISR stays idle, and the log
ignores any compare that still arrives, so the class, ``SIG_*``,
``RETRIES``, cause 0 and the retry and re-run orders all stay untouched,
whatever ``RETRY_LIMIT`` and ``DIAG_EN`` hold. The compare count is not
checked in this mode either. A run with no cause then ends as complete with
the error pair at ``(0, 1)``.

The run result is computed from the log: aborted if any of causes 1, 2, 3 or
18 is set, then BIST fault for any other cause except 0, then fail, then
intermittent, then complete for a manufacturing run and pass otherwise.

.. list-table::
   :header-rows: 1

   * - Event
     - In a run
     - Outside a run
   * - ``ABORT`` before any ``all_accepted``
     - cause 18, exit
     - ignored
   * - ``ABORT`` after ``all_accepted``
     - cause 1, exit
     - ignored
   * - ``ABORT`` once exit or stop is in force, or from ``flush_done`` on
     - ignored, but kept aside after ``flush_done`` and taken as cause 1 if a
       retry of the last interval reopens the windows
     - ignored
   * - ``denied``, ``droop_abort``
     - cause 2 or 3, exit
     - ignored
   * - any BIST fault cause
     - logged, exit
     - logged, result BIST fault, error set, no exit, and the backstop only
       if the partition is clamped

``exit_run`` rises in the cycle after the cause is detected and stays high
until the run ends. ``qch_timeout`` is held with it after a Q-channel
timeout. A ``LOG_CLEAR`` returns the log to result none and the error pair to
``(0, 1)``, except that a cause detected in the same cycle, a held check
among them, is kept in both.

Run record
^^^^^^^^^^

The class that ``RESULT`` shows is decided from the log's flags, and a flag
stuck at the wrong value could make it read pass with no run behind it. With
``log_logged_q`` stuck at 1, for example, the class is pass from power-up
with the error pair clear. ``RESULT`` therefore reads pass, intermittent or
complete only while a positive record says that a run has ended. The record
is kept in two forms that are built apart:

.. list-table::
   :header-rows: 1

   * - Form
     - Flop
     - Set
     - Cleared
   * - first, true
     - ``log_record_q`` in ``uvl_guard_log``
     - at the edge at which the log's running flag falls, if
       ``log_record_start_q`` is set
     - ``START``, a ``LOG_CLEAR`` that the log's filter takes, ``rst_n``
   * - second, complemented (0 when set)
     - ``shadow_record_inv_q`` in ``uvl_guard_shadow``
     - at the edge at which the second copy's own run ends, if
       ``shadow_record_start_inv_q`` is low
     - ``START``, a ``LOG_CLEAR`` that the second copy's filter takes,
       ``rst_n``

Each form has its own start flop, which ``START`` sets and the form clears
when it is set, so a form is set at most once per ``START`` and only at the
end of a run that it saw begin. The second form does not look at the log's
run flags. ``uvl_guard_shadow`` registers ``run_active`` itself, keeps
complemented running, run-seen and ending flops, and ends the run by the
log's rules: ``run_active`` low after having been high, the progress timeout
(from the complemented check flop) when it never rose, the release bound of
``GUARD_RELEASE_CYCLES``, or ``force_safe``. In a healthy block both forms are
set at the edge at which ``RESULT`` leaves running. A running or ending flop of
the log that is stuck sets at most the first form, or leaves only the second
to be set.

The two forms are compared in every cycle. A difference sets
``shadow_record_error_q`` and its complemented twin, which hold until
``rst_n`` and carry cause 21 into both copies of the cause path, as the run
status check carries cause 20. ``CAUSE`` shows it two cycles after the forms
split, and a ``LOG_CLEAR`` logs it again.

``RESULT`` is built in two halves. Bit 3 is set only in the three good codes
(``0xB``, ``0xD``, ``0xE``), and so is a pattern of exactly two ones in bits
[2:0]. The log drives bit 3 as the class's bit 3 AND both forms.
``uvl_guard_shadow`` drives bits [2:0] with an AND of its own: the class's
bits when the class is good and both forms are set, ``010`` (BIST fault) when
the class is good without them, and the class's bits otherwise. A good class
without the record therefore reads ``0x2``. No single stuck net of the two
gates, and no single stuck bit of ``log_t.result`` on its way to the register
file, makes a good code out of any other class, because the two halves come
from separate gates in modules that synthesis keeps apart and every other
code differs from each good one in at least two bits.

Cause 21 from the forms asks for the exit in a run like any BIST fault. The
log cannot order it once its ending flop has stuck at 1, because it no
longer sees the run, so ``uvl_guard_shadow`` orders it too. Its exit flop
(``shadow_exit_inv_q``, low for the order) is set one edge after the forms
split while its own tracking shows the run, is cleared by ``START`` and the
end of its run, and is ORed into ``guard_seq_t.exit_run``. A healthy block
never sets it.

For example, with ``log_logged_q`` stuck at 1 no form is set, so ``RESULT``
reads ``0x2`` from power-up, with no cause and the error pair clear, and
``START`` is refused. A clean run sets both forms and reads pass, which is
its right result, and a ``LOG_CLEAR`` brings back ``0x2``. If
``log_ending_q`` sticks at 1 in the middle of a run, the log ends the run at
the next edge and sets the first form alone. ``RESULT`` reads ``0x2`` instead
of pass from that edge, cause 21 follows two cycles later, and the second
copy's exit order takes the run to the handoff. Stuck from power-up, the same
flop sets ``log_logged_q``, so ``RESULT`` reads ``0x2`` and ``START`` is
refused.

Running with both units idle
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A healthy run ends in the log within a few cycles of the sequencer and the
isolation unit going idle. If the log's run tracking is broken, for example
with ``log_ending_q`` held in reset, ``RESULT`` would stay at running after
a handoff that has already released the partition, and the register file's
lock would never open. ``uvl_guard_health`` counts the cycles in which the
log's class reads running while ``seq_guard_state`` is ``SEQ_IDLE`` and
``isol_guard_state`` is ``ISOL_IDLE``, and restarts at any other cycle. The
edge that closes the 32nd such cycle in a row (``GUARD_IDLE_CYCLES``) sets
``health_idle_error_q`` and its complemented twin, which hold until
``rst_n`` and carry cause 21. The twin turns a running class into BIST
fault in ``uvl_guard_shadow``'s half of ``RESULT``, a path that passes
through neither ``log_running_q`` nor ``log_ending_q``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Seen
   * - ``t``
     - first cycle with both units idle and the class at running
   * - ``t + 31``
     - 32nd such cycle, the flag is set at its closing edge
   * - ``t + 32``
     - ``RESULT`` reads BIST fault
   * - ``t + 33``
     - ``CAUSE`` bit 21
   * - ``t + 34``
     - error pair ``(1, 0)``

The log's own flags can still show the run then, so ``exit_run`` rises with
cause 21. An idle sequencer ignores it, and the backstop stays unarmed
because the run has already seen ``rh_req``, or no port ever accepted, so
there is no handoff. With no run at all (``log_running_q`` stuck at 1 from
power-up) the fault is logged 32 cycles after ``rst_n`` like any BIST fault
outside a run.

A sequencer that never leaves idle after ``START`` meets the check as well,
32 cycles after ``START``. ``RESULT`` reads BIST fault with cause 21 from
there, and the progress watchdog still ends the run in the log with cause 7.

Error rails
^^^^^^^^^^^

``safe_err_p`` and ``safe_err_n`` come from two instances of
``uvl_guard_rail``. Each rail takes the new cause vector (cause 0 excluded),
its own copy of the check flops, its own compare fail and the abort order
into flops of its own, reduces them and sets its error flop. Rail A's copy
and compare fail come from the log, rail B's from the second copy (see
`Second copy of the cause path`_). Rail A keeps true values and reduces with
an OR. Rail B (``INVERTED``) keeps every flop
complemented, reduces with an AND of the complements and clears
``safe_err_n`` on a cause. The two rails therefore share no gate and no flop
after the log's cause vector, so no single stuck node in a rail can hide a
cause on both.

.. list-table::
   :header-rows: 1

   * - Stage
     - Rail A
     - Rail B
   * - 1
     - cause, abort and compare-fail flops
     - the same flops, complemented
   * - 2
     - OR into ``rail_reduced``, sets ``safe_err_p``
     - AND into ``rail_reduced`` (low on a cause), clears ``safe_err_n``

The error pair follows a cause one cycle after the log's ``CAUSE`` register.
A ``LOG_CLEAR`` that the rail's own filter accepts wins over the reduction,
because whatever the cause flops hold in that cycle was logged before the
clear. The error flop then loads the reduction of the rail's cause flop
inputs (``rail_cause_d``) instead of a plain ``(0, 1)``, so it takes exactly
the causes that the log's ``CAUSE`` register loads at the same edge. A check
that holds its flag, such as the compactor parity, train, selection or run
status check, or a ``tp_mode`` stuck at 1, therefore keeps the pair at ``(1, 0)`` in every
cycle. A plain clear would let the pair read ``(0, 1)`` for the one cycle
until the cause flops had taken the cause again, and a safety manager that
sampled it then would see no error. The extra term is one OR (rail A) or AND
(rail B) of the vector that already feeds the cause flops, placed in front of
the error flops, which stay the outputs. The guard checker asserts
that a cause held for two cycles sets the pair
(``a_held_cause_keeps_error``) and that a clear leaves the error set exactly
when it leaves ``CAUSE`` other than 0 (``a_clear_error_follows_cause``).

Both error flops load at the same edge from the same inputs, so in a healthy
block the pair is complementary in every cycle. The log compares the two
flops, and a pair that is not complementary is logged as cause 16, which also
ends a run. A rail that lost one cause flop then still reports through the
rails cause and the pair ends as ``(1, 0)``. A rail whose reduction is stuck
cannot report at all, and the pair stays at ``(0, 0)`` or ``(1, 1)``, which
the safety manager reads as a broken block. ``log_t.error`` is set when
either rail shows the error.

Synthesis would merge the two reductions if it saw them in one module,
because they compute the same function. ``uvl_guard_rail`` therefore carries
the ``keep_hierarchy`` attribute. The OpenROAD flow reads the RTL with
``read_slang --keep-hierarchy``, and Yosys's ``flatten`` (inside
``synth -flatten``) leaves a module with this attribute as its own cell, so
the netlist of ``make synth`` holds ``u_rail_a`` and ``u_rail_b`` as two
modules with their own gates and nothing is shared across their boundary.
No line in ``syn/`` is needed for it. ``make elab`` reads the design without
``--keep-hierarchy`` and is not affected.

Second copy of the cause path
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The rails are apart, but the log in front of them is built once. A stuck
check flop, a stuck bit of the log's cause vector, a stuck compare valid or
run mode flag, or a stuck ``LOG_CLEAR`` would hide a fail or a BIST fault
from both rails alike. ``uvl_guard_shadow`` therefore keeps a second copy of
each of these, complemented and computed from the raw inputs, and feeds rail
B from it. Like the rails it carries ``keep_hierarchy``.

.. list-table::
   :header-rows: 1

   * - State
     - Log's copy (rail A)
     - Second copy (rail B)
   * - check flops
     - ``check_cause``, one flop per check
     - ``check_cause_inv``, a complemented flop beside each check flop,
       loaded from the same check
   * - compare valid
     - ``compare_valid_q1``, ``compare_valid_q2``
     - ``shadow_valid_n_q1``, ``shadow_valid_n_q2``, low for a compare, from
       ``sig_valid`` and ``pattern_last``
   * - run mode
     - ``log_mode_q`` from the true configuration at ``START``
     - ``shadow_bist_q`` from the complemented copy at ``START``
   * - sticky causes
     - ``log_cause_q``
     - ``shadow_cause_inv_q``, complemented
   * - ``LOG_CLEAR``
     - the log's own filter
     - the second copy's own filter, and one in each rail

Rail B takes the complemented check flops into its cause flops next to the
log's new causes, and its compare fail is tree B's root qualified by the
second copy's valid and mode. It counts every compare of a BIST run, those of
a diagnostic re-run included. That is harmless because a re-run only follows
a final fail, which has already set the error.

Every cycle the two copies of each item are compared, and any difference is
registered as ``shadow_split_q``, which the log records as cause 16. The
``CAUSE`` register and the run result read the OR of both cause vectors, so a
cause that one copy lost still counts. For example, with the log's bit 12
stuck at 0 a PRPG parity fault outside a run still reads as a BIST fault with
causes 12 and 16, where before it read as a pass with the error pair set.

At the end of a run the log also checks that the result it is about to show
agrees with the error pair. A run with no cause, no fail and no intermittent
interval, but with the error set or cause 0 logged, gets cause 16. This
catches a lost fail flag or a mismatch node stuck at 0 in the log, which the
rails see through their own compare fail.

``LOG_CLEAR`` arrives as a one-cycle command, and the register file can
issue it in at most three consecutive cycles. Each filter refuses a fourth
cycle and every clear after it until ``rst_n``, and reports it: the log and
the second copy as cause 16, and each rail by setting its error. A stuck
command from reset is therefore logged four cycles after reset, and it can
never again clear the pair. A filter whose output is stuck at 1 clears only
its own part, which the cross-check or the pair then shows. The filters of
rail B and of the second copy keep their counter and flag complemented, so a
flattened netlist cannot merge them with the log's and rail A's, which
compute the same function from the same input.

What stays single
^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Node
     - Why it is left single
   * - logic in front of each check flop (timers, count comparators, one-hot
       decoders, parity XORs)
     - a stuck node there hides only its own check, and matters only together
       with a second fault in the checked unit
   * - the log's local causes (abort, deny, droop, early abort, classes
       missing, rails fault) in ``log_cause_new``
     - the abort causes are not a fail or a BIST fault, and the others are
       second checks behind a copy that is already duplicated
   * - ``shadow_split_q``, the comparison of the two record forms, the
       idle count, the end-of-run check and the clear filters' stuck flags
     - each checks a copy against another, so its own fault is latent until
       a second fault occurs
   * - the compare strobe from ``uvl_misr``, the expected signature source
       ``head.signature`` and the compare interval
     - they lie outside the guard or are checked by the counts (cause 14)
   * - the class decision in front of the record (cause view, fail and
       intermittent flags, run mode)
     - a stuck node there can misread one class for another, the flags are
       backed by the end-of-run check against the error pair, and the error
       pair, which the safety manager reads, does not pass through it
   * - the run end terms that both record forms take (``START``,
       ``log_run_stale``, ``force_safe``)
     - stuck at 1 each of them also logs cause 14 or keeps the log at
       running for the idle check, and stuck at 0 each only matters together
       with the sequencer fault that it ends

Backstop
^^^^^^^^

The backstop arms when a run in which every port accepted has ``exit_run``
raised or has ended, or after a Q-channel timeout of the entry's answer wait
(one logged between the first rise and the first fall of ``qch_wait`` in the
run), as long as ``handoff_request`` has not been seen in this run. It is a
level, so a port that accepts after the exit was ordered still arms it. The exit order and the
end of the run are remembered until the next ``START``, because a sequencer
whose state is broken can drop ``run_active`` without ever starting the exit,
which ends the run for the log and clears ``exit_run`` while the partition is
still clamped with ``scan_en`` high. It also arms while ``uvl_isol`` reports
every port accepted and the log sees no run at all. Only a broken sequencer
leads there, for example one whose next-state logic raises the entry without
a ``START``, which the log records as a BIST fault outside a run while the
partition is clamped. If ``handoff_request`` has not risen after
``GUARD_BACKSTOP_CYCLES`` (128) armed cycles, ``force_safe`` and
``hold_quiesce`` are set and kept until ``rst_n``, not even ``LOG_CLEAR``
clears them. An ``ABORT`` sampled at edge ``t`` sets ``force_safe`` at edge
``t+128``, and ``uvl_isol`` takes it into ``rh_req`` one edge later. A fault
found by the health checks adds their two register stages, which is still far
inside the specification's 256 cycles. A quiesce cancel never arms it, because
nothing was clamped, and neither does a cause after the handoff, such as a
wake-up timeout. A wake-up timeout of a quiesce cancel does not arm it
either, because that run ends without clamp or handoff, and nor does a
timeout of the ready wait, which is logged before ``qch_wait`` ever rises in
the run. Forcing the safe state there would lower ``q_reqn`` on a port that
is still out of run.

The log must explain the clamped partition for as long as it stays clamped.
While ``force_safe`` is set, ``uvl_guard`` ORs cause 14 into the check causes
and clears it in their complemented copy, ends the run for the log, and masks
``LOG_CLEAR`` to the log, both rails and the second copy. ``RESULT`` leaves
running two cycles later, and the register file then refuses ``START``
because the log holds a result.

The same mask applies while the backstop is armed and counting. Take a
sequencer stuck in idle after its partition has accepted the quiesce. The log
ends the run with a BIST fault while the partition is still clamped.
``RESULT`` leaves running, and from there only our own term holds the run
lock (see `Run lock`_), which the register file does not apply to
``LOG_CLEAR``. Without the mask, a
``LOG_CLEAR`` there would clear ``RESULT``, ``CAUSE`` and the error pair, and
a ``START`` after it would clear the run history that the backstop counts
from, so the safe state would come only from the progress watchdog of the new
run. With the mask the log keeps its result until the backstop decides, and
``START`` stays refused. The exit of a healthy block is not changed. The arm
is high in an exit that ``exit_run`` orders, from the order until
``handoff_request`` rises, but ``RESULT`` reads running for all of that time,
because the log ends the run only once the sequencer is idle after the
handoff, so the register file's run lock already refuses ``LOG_CLEAR``.

The mask is one gate ahead of all four clear filters, like the command input
they already share. A stuck 1 there is refused as a stuck clear and a stuck 0
only keeps the error set. The diagnostic part of the log in ``uvl_diag``
still clears on ``LOG_CLEAR``, in the count as in the safe state.

``STATUS.ISOLATED`` comes from the sequencer's entry request, which a broken
sequencer can drop while the backstop holds the partition clamped. The log
therefore keeps a flag of its own that any ``START`` since ``rst_n`` sets,
and sends ``log_t.safe_hold`` (the flag AND ``force_safe``) to the register
file, which ORs it into ``STATUS``. A safe state forced with no ``START``
since ``rst_n`` leaves the bit as the sequencer reports it.

Run lock
^^^^^^^^

The register file locks the configuration, ``TP_ENABLE``, ``START`` and
``RELEASE`` (and makes ``ABORT`` do nothing) while the sequencer reports a
run or ``RESULT`` reads running. Both can drop while a broken sequencer has
left the partition clamped, and ``RESULT`` leaves running at the run end
that starts the backstop's count. We therefore send our own term on
``log_t.run_lock``, which the register file ORs into its lock. It is the OR
of two terms, each from our own flops:

.. list-table::
   :header-rows: 1

   * - Term
     - High
   * - ``backstop_run_lock_q``, registered ``backstop_armed`` OR
       ``force_safe`` OR ``isol_guard_status.busy`` outside the isolation
       unit's two done states
     - while the isolation sequence runs, from the edge at which ``RESULT``
       leaves running at the end of a run that was clamped and has seen no
       ``rh_req``, through the count, and in the safe state until ``rst_n``
   * - ``log_running_q`` while ``health_idle_error_q`` is low
     - while the log's class reads running

The arm rises one edge before ``RESULT`` leaves running, because it follows
the log's ending flop, so the registered term takes over at the same edge and
the lock has no gap. A run that the log ends while the quiesce is still going
on (a sequencer that drops ``run_active`` right after ``START``, say) cannot
arm the count before every port has accepted, and the isolation unit's busy
flag holds the lock until then. The flag counts only outside the exit-done
and cancel-done states, where the partition is already released. A broken
sequencer can keep ``run_active`` high for ever and the isolation unit then
waits in its done state, so with the whole busy flag the lock, and
``STATUS.RUN_ACTIVE``, would hold until ``rst_n`` after a completed
handoff. In a healthy exit the term falls before ``RESULT`` leaves running,
which holds the lock on its own until then. The second term repeats ``RESULT``'s running code ahead
of the output bits. One stuck bit of ``RESULT`` turns running into ``0x3``,
``0x5``, ``0x6`` or ``0xF``, which the register file does not take for
running, and without the term a run would lose its lock. In a healthy block,
outside the backstop's window, ``run_lock`` is high exactly while ``RESULT``
reads running, so it changes nothing there. ``STATUS.RUN_ACTIVE`` shows the
lock. ``LOG_CLEAR`` keeps its own rule in the register file, and the mask
above limits it to the diagnostic part of the log while we count and in the
safe state.

The safe state clamps the partition and holds every ``q_reqn`` low, so it
must only ever be forced on a partition that its own run has quiesced. The
isolation checker's clamp invariant is off while ``force_safe`` holds, so the
guard checker asserts this instead: ``force_safe`` rises only after a cycle in
which every port of the run had accepted, or the entry's answer wait had
timed out after ``qch_wait`` rose. The abort proof (``make formal-abort``)
proves the same for the cycle in which the backstop decides, by k-induction
at depth 4, with
``uvl_seq``, ``uvl_isol`` and ``uvl_guard`` at one Q-channel port, two
intervals of two patterns and shift lengths up to 2.

Choices where the specification is silent
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

* ``retry`` is a one-cycle strobe and ``stop`` a level held to the end of the
  run.
* A rails fault logs the interval's class as BIST fault.
* Error flops that are not complementary are logged as cause 16, like
  compare rails that disagree.
* A final fail found while an exit or stop is already in force is not
  re-run, but a missing table is still logged in ``DIAG_RUN.NO_TABLE``.
* ``retry_diag`` is high only together with ``retry``.
* ``guard_diag_t.exit_run`` carries ``exit_run`` to ``uvl_diag``, which sets
  no ``DIAG_RUN`` or ``DIAG_CLEAN`` bit for a re-run whose last result meets
  it.
* Cause 0 is set by any mismatch, including one that a retry later turns into
  intermittent.
* If ``run_active`` never rises after ``START``, the progress watchdog logs
  cause 7 and that timeout also ends the run, so ``RESULT`` and the run lock
  do not stay at running. If the sequencer's state stays idle as well, the
  idle check has logged cause 21 before that.
* A good class with neither form of the run record set reads BIST fault and
  logs no cause, because the forms agree. This is the state of a log whose
  logged flag is stuck at 1, and the error pair stays as the causes leave
  it.
* A BIST run that ends with no cause and no fail must have classified every
  configured interval (counted from the complemented copy) as pass or
  intermittent, or cause 14 is logged. This turns a stuck compare valid, or a
  stuck stop or exit flop, into a BIST fault instead of a pass.
* The guard's view of the windows for ``tp_en`` needs both the sequencer's
  state and the isolation unit's active state, so a word left on the port
  once either has moved on is cause 19.
* Of the test-point checks only the change check holds cause 19 until
  ``rst_n``. A wrong word or ``tp_mode`` is reported for as long as it lasts,
  so ``LOG_CLEAR`` clears it once the fault has gone.
* An ``ABORT`` before every port is known to have accepted is held until the
  isolation unit either cancels the quiesce (cause 18) or raises the handoff
  request (cause 1), because an abort that meets the last accept in the
  synchronizers can still end either way. ``exit_run`` rises at once.
