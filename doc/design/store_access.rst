OTP reader and register views
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``uvl_store`` reads the OTP image for the sequencer and ``uvl_access`` holds
the registers that software and the tester see. Both sit at the edge of the
block and neither touches the scan data.

OTP reader
^^^^^^^^^^

``uvl_store`` is split in six modules, so that the override tables, the
diagnostic words and the top-up streams share the read path with the record
fetch.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``uvl_store_read``
     - the OTP port, one read outstanding, tag and flush
   * - ``uvl_store_secded``
     - the (72,64) decoder in two register stages
   * - ``uvl_store_table``
     - override table walk, entry checks, entry hold, diagnostic words
   * - ``uvl_store_topup``
     - the check of record word 12, over two cycles
   * - ``uvl_store_stream``
     - stream walker, stream buffer of four words and ``STREAM_STATUS``
   * - ``uvl_store``
     - header check, record assembly, staging buffer, state machine and the
       arbitration of the read engine

A client hands the read engine an address and a tag. The engine raises
``otp_req`` for one cycle from a flop and keeps the read outstanding until
``otp_rvalid``. An answer in the cycle of the request itself is not taken,
because the OTP answers at the earliest one cycle later, and an answer with no
read outstanding is dropped. The next request can leave in the cycle after
the answer, so a word costs at least two cycles. ``otp_wait`` is high from the
cycle of ``otp_req`` up to and including the cycle of the answer.

A flush (start, stop, restart or an error) cannot take back a read that the
OTP has already seen, and the port carries no tag. We therefore keep a
flushed read outstanding, mark it to be discarded and send nothing new until
its answer has come and gone. Otherwise a late answer from before a restart
would be taken for the first word after it. The guard's OTP watchdog still
covers a flushed read that is never answered.

The decoder registers the word with its syndrome and overall parity in the
first stage and corrects and classifies it in the second.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - 7-bit syndrome (recomputed check bits XOR received bits 0 to 6) and the
       parity of all 72 bits, straight from the port
   * - 2
     - flip the data bit whose position equals the syndrome, classify as
       clean, corrected or uncorrectable (``otp_rerror``, double error, or odd
       parity with a syndrome above 71)

A corrected word includes a single error in a check bit, where the data is
already right. Every corrected word pulses ``store_guard_t.corrected`` and
adds one to ``corrected_count``, which saturates at 65535 and is cleared only
by ``rst_n``.

Record fetch
^^^^^^^^^^^^

A start in manufacturing mode (``cfg_len_t.mode``) is ignored, so such a run
reads nothing and ``header_ok`` stays 0. On ``seq_store_t.start`` in BIST
mode we latch ``last_index`` from the configuration's ``interval_last``,
which the run lock holds for the whole run, read the header at 0x0000
and check magic, version and a record count above ``last_index``. Then
records ``first_index`` to ``last_index`` are read in order, word 0 to word
11 at ``0x0010 + 16*i + w``, and word 12 as well in an image of version
0x02. Each read carries a tag with the stage, the
record index it was read for and the word number, so the write side needs no
counter of its own and the index check compares against the tag.

The staging buffer has two stages of one ``record_t`` each, in flops. A
stage becomes busy when word 0 of a record is requested for it and valid when
its last word has been written without an error (word 11, or in version 0x02
the cycle in which the check of word 12 finishes). The stage under the head pointer
is presented in four parts. ``store_guard_record`` carries the fields that
the guard reads (``record_head_t``, with the test-point word ``tp_word`` from
bits [15:0] of word 11), ``store_seq_t.head`` only the capture setting, the
low-toggle share and the test-point word that the sequencer reads
(``record_seq_t``), the seed goes straight to ``uvl_prpg`` on
``store_prpg_seed`` and the mask base to ``uvl_xmask`` on
``store_xmask_base``. All of them hold until ``release_stage`` frees the stage
and moves the pointer. Word 0 of the next record is requested only into a stage that is not
busy, so with a slow consumer at most two records are ahead.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - ``STORE_IDLE``
     - no run
   * - ``STORE_HEADER``
     - header read requested or under check
   * - ``STORE_FETCH``
     - requesting record words
   * - ``STORE_FULL``
     - next record waits for its stage to be released
   * - ``STORE_WAIT``
     - every record up to ``last_index`` requested
   * - ``STORE_ERROR``
     - an error was found, no more reads until start or stop

.. list-table:: Errors
   :header-rows: 1

   * - Finding
     - Pulse
   * - uncorrectable word, header included
     - ``uncorrectable``
   * - wrong magic or version, record count not above ``last_index``
     - ``bad_header``
   * - ``STAGGER`` of 7 in word 0
     - ``bad_header`` (bad record field)
   * - ``INDEX`` in word 0 differs from the index read for
     - ``index_error``
   * - override entry out of order, beyond ``PATTERN_LAST``, a group
       repeated within its pattern, or word 0 bits above 10 set
     - ``bad_header`` (bad record)
   * - uncorrectable override or diagnostic word
     - ``uncorrectable``
   * - word 12 breaking a rule of the top-up word, the length rule included
     - ``bad_header`` (bad record)
   * - a left-over bit set in the last word of a stream
     - ``bad_header`` (bad record)
   * - uncorrectable stream word
     - ``uncorrectable``

An error flushes the read path and moves to ``STORE_ERROR``. A record with
an error never becomes valid, while records completed before it stay in the
buffer. A word that meets a start or stop in the same cycle belongs to the
dropped run and raises no pulse. Word 11 goes through the decoder like
every other word, so a single-bit error in it is corrected and counted and a
double-bit error is an uncorrectable word. Header fields other than magic,
version and count, and reserved record bits (bits [63:16] of word 11
included), are not checked, because the specification
defines a bad header and a bad record by those fields only. ``LOW_TOGGLE`` is
passed on as read.

``restart`` drops both stages and any read in flight and fetches again from
the new ``first_index`` without reading the header. A restart before the
header has been checked reads the header again. A restart in ``STORE_IDLE``
or ``STORE_ERROR`` is ignored. ``stop`` drops everything and returns to
``STORE_IDLE``. ``header_ok`` is cleared by a start and by ``rst_n`` only, so
``OTP_STATUS.HEADER_OK`` still reads 1 after the run.

Override tables and diagnostic words
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``uvl_store_table`` walks the override tables of intervals ``first_index``
to ``last_index`` in order. For interval ``k`` it waits until a valid stage
holds record ``k`` (it compares the index of both stages), copies the count
and the table address, and reads the entries one at a time: word 0, checked
on arrival, then word 1. A checked entry sits in a hold register until the
X-mask stage takes it, which is when the stage is empty or holds the same
pattern. Word 0 of the next entry is asked for as soon as word 1 of the held
entry has been asked for and the stage is sure to take the held entry, so the
read engine has the request in the cycle word 1 is answered and gives the
port to a record word only when the reader really has to wait. The new word 0
lands at least two cycles after the push. After the last entry of a table it
moves on to the next interval.
Record ``k`` is valid at the latest when the sequencer loads interval ``k``,
and it is released one window later, so the walk always finds it in time.

The read engine serves one client at a time. A diagnostic word goes first,
then word 1 of an entry, then word 0 of the next entry, and a record word
only when the table reader has nothing to ask. That is the order in which
the words are needed: a table word one pattern ahead, a record one interval
ahead.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``store_xmask_t.push``, ``entry``
     - one entry (interval, pattern, group, word) into the X-mask stage, from
       a flop
   * - ``store_xmask_t.clear``
     - empty the stage, one cycle after a start, restart or stop
   * - ``store_diag_t``
     - the SECDED-corrected table word of a pattern of a diagnostic re-run,
       valid for one cycle, in the cycle after that pattern's first unload
       sample
   * - ``store_seq_t.unload_ready``
     - every entry (and diagnostic word) of ``unload_next`` is staged,
       registered

We know a pattern is complete when the next entry has been checked with a
later pattern, or the table is exhausted. So ``unload_ready`` compares
``unload_next`` with a floor key, ``{interval of the table, pattern of the
newest checked entry}``: every key below it has all its entries in the stage,
because the table is sorted. After the last table every key is staged. For
example, with entries on patterns 3, 3 and 5 of interval 2, the floor is
``2.3`` after the first two checks, so ``unload_next = 2.3`` waits, and it
becomes ``2.5`` when the third entry is checked, which readies ``2.3`` and
``2.4``. The flop adds one cycle, which the sequencer absorbs because
``unload_next`` changes at a window's first decision and is next tested a
whole window later. ``unload_ready`` is 1 while the store is idle and when
``unload_next`` is not valid, and 0 before the header is checked and after
an error.

A restart with ``seq_store_t.diag`` set also reads the diagnostic table of
``first_index``: word ``DIAG_ADDR + p`` for ``p`` from 0 to ``PATTERN_LAST``,
one at a time into a second hold register. The word is handed to
``uvl_diag`` when its pattern starts to unload, so ``uvl_diag`` needs only
one register, and the next word is read after that. With a diagnostic
address of 0 nothing is read. A restart or a start reads every table again
from its first entry.

The stage takes one pattern and the hold one entry, so a window may read up
to eight entries of its next pattern, the first entry of the pattern after
it and one diagnostic word, 17 words in all, while unloading. The unit test
runs every pattern with eight entries and a diagnostic word, at ``L = 200``
and an OTP latency of 20 cycles, through a full run and a diagnostic re-run
with the record reads in between. No window waited (0 cycles, measured by
``make test``, ``unit/store``).

Top-up streams
^^^^^^^^^^^^^^

A top-up interval takes ``D*L*C`` stream bits from OTP, ``C`` per
deterministic slot, and at ``C = 8`` a window uses a new word every eight
slots. The store therefore reads the stream ahead into a buffer and gives
stream reads the first place at the read engine.

``uvl_store_topup`` checks word 12 as it leaves the decoder, in two register
stages. The first registers the field checks (``D`` at most ``P``, ``C`` one
of 1, 2, 4 and 8, ``STREAM_LEN`` not 0, ``STREAM_ADDR + STREAM_LEN`` at most
0x1_0000, reserved bits 0, ``LOW_TOGGLE`` 0, and the whole word 0 when ``D``
is 0) and the product ``D*L``. The second shifts the product by ``log2 C``,
subtracts one to get the index of the stream's last bit and compares its
upper bits with ``STREAM_LEN - 1``, which is the length rule
``64*(STREAM_LEN-1) < D*L*C <= 64*STREAM_LEN`` with no divide. The low six
bits are the last used bit of the last word, which the stage keeps for the
reader. We split the check so that the multiply and the compare do not share
a cycle, and the record becomes valid, or bad, with the second stage.

For example, with ``C = 2``, ``L = 200`` and ``D = 3`` the interval injects
1,200 bits. The last bit index is 1,199, which is bit 47 of word 18, so
``STREAM_LEN`` must be 19 and bits 48 to 63 of word 18 must be 0. The last
word carries 48 used bits.

``uvl_store_stream`` walks the run's intervals in order, as the table reader
does, and waits at each for a valid stage that holds its record. A
pseudo-random record is passed over at once. For a top-up record the walker
takes the stream address, the length and the last bit index, and requests
the words in address order. Each read carries a tag with the interval, a
first and a last flag and the last bit index. The walker moves to the next
interval with the request of the last word, so the next top-up stream is
read as soon as the current one has been read to its end and the next record
is staged, while the buffer still holds the end of the current stream.

The buffer has four entries. Entry 0 is the head register toward
``uvl_decomp``, a pop shifts the others down, and an answer goes into the
first entry left free. An entry holds the corrected word, its parity bit
(the XOR of the 64 corrected bits), the last flag, and the first flag and
interval for ``STREAM_STATUS``. A read leaves only while the words in the
buffer and the reads in flight together leave room for it, so every answer
has a place.

The read engine serves a stream word while the buffer has room, then a
diagnostic word or an override entry, then a record word. A stream word is
needed within a few slots, an override a pattern ahead and a record an
interval ahead, and a stream read never waits behind more than the one read
outstanding.

An answer for a stream's last word is checked before it is pushed: a bit
above the last bit index is a bad record (cause 9), found at that read. An
uncorrectable stream word is cause 8, and a stream read that is never
answered is the OTP timeout of any read. Either error stops every read until
the next start or stop, as for a record.

``seq_store_t.stream_flush`` empties the buffer. The reads still in flight
are counted as stale, and because the engine answers in order, the next that
many stream answers are dropped and raise nothing (an uncorrectable one
included, since it will be read again). A flush alone rewinds a stream that
still has words to request to its base. In a run the sequencer raises the
flush together with a start, a restart (retry or re-run) or a stop, which
restart the walk from the run's or the retry's first interval, so a stream is
read from its base every time its record is read for a load. No word read
before a flush reaches the decompressor after it.

``STREAM_STATUS`` counts the words that leave the head. A word flagged first
starts the count again at 1 with its interval, so a retry or a re-run shows
its own stream, and ``ACTIVE`` is 1 after a word that is not the stream's
last. A flush leaves the register as it is. ``START`` and ``rst_n`` clear
it. After an abort, a stop or a BIST fault it shows whichever stream the
decompressor took its last word from.

Register views
^^^^^^^^^^^^^^

``uvl_access`` puts the APB slave and the TAP in front of one register file.
The TAP runs on ``tck`` and its ``REG_ACCESS`` requests cross to ``clk``
through the four-phase handshake wrapper.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``uvl_access``
     - APB front end, the TAP, the handshake and the register file
   * - ``uvl_access_regs``
     - registers, ownership, run lock, refusal rules and the arbitration of
       the two requesters
   * - ``uvl_tap``
     - IDCODE and BYPASS registers and the falling-edge output stage
   * - ``uvl_tap_ctrl``
     - the 16-state controller
   * - ``uvl_tap_ir``
     - instruction register and data register select
   * - ``uvl_tap_access``
     - the ``REG_ACCESS`` data register, its status and ``OVERRUN``

The APB side has no wait states. A transfer is served in its setup phase, so
the answer is registered and ``apb_pready``, ``apb_prdata`` and
``apb_pslverr`` all come from flops in the access phase. ``apb_pready`` resets
to 0. A transfer whose access phase met ``rst_n`` sees ``apb_pready`` low,
and the slave serves it in the first cycle after reset (``psel`` and
``penable`` high with ``apb_pready`` low) and completes it one cycle later. A
write with ``apb_pstrb`` other than 4'b1111 or ``apb_pprot[0]`` low is
refused in the APB front end and never reaches the register file.

Arbitration
"""""""""""

The register file serves one request per cycle, always against its
registered state, so the refusal rules run once between ``apb_pwdata`` and
the ``apb_pslverr`` flop. APB takes every cycle in which it has a request. A
TAP request that meets one is parked in ``tap_wait_q`` and served in the next
cycle, against the state that APB left. APB cannot present a request in two
cycles running (a setup phase is always followed by an access phase), so the
TAP waits at most one cycle, and the checker asserts that bound. For example,
when both sides write ``START`` in the same cycle while the block is unowned,
APB takes ownership and starts, and one cycle later the TAP's ``START`` sees
the run lock and is refused. The sequencer and log views move on by that one
cycle, which is the same as the TAP request arriving one cycle later.

.. list-table::
   :header-rows: 1

   * - State
     - Reset
     - Changed by
   * - configuration (``cfg_t``)
     - register reset values
     - accepted configuration write, reset values on an ownership take
   * - complemented copy (``cfg_len_t``)
     - complement of the reset values
     - the same writes, from its own flops
   * - test-point word (``TP_ENABLE``)
     - 0
     - accepted ``TP_ENABLE`` write, 0 on an ownership take
   * - manufacturing registers (``access_xmask_t``)
     - 0
     - accepted ``MFG_*`` write, 0 on an ownership take
   * - owner
     - none
     - take on configuration write or ``START`` while unowned, ``RELEASE``
   * - run pending (``run_pending_q``)
     - 0
     - set by an accepted ``START``, cleared once ``run_active`` or a running
       result is seen
   * - TAP wait flag
     - 0
     - a TAP request that met an APB request, cleared when it is served

The run lock is built from two views. The run itself (``run_in_progress``)
lasts while the pending flag is set, while the guard's result reads running,
or while ``seq_access_status.run_active`` is high with the result still 0.
The pending flag covers the cycles between the accepted ``START`` and the
sequencer's ``run_active``, so no second ``START`` or configuration write can
slip in, and the running result covers the cycles the guard takes to settle
the result after the sequencer has ended the run. The guard adds its own
view, ``log_t.run_lock`` (high while its self-check counts after a run's end
and in the safe state) and ``log_t.safe_hold``. The lock (``run_locked``) is
the OR of all of them, so a sequencer whose report drops early, or a stuck
bit in one of the two views, cannot open it while the other view still
holds. It refuses configuration writes, ``TP_ENABLE`` among them, ``START``
and ``RELEASE``, lets ``ABORT`` through as a pulse, and is what
``STATUS.RUN_ACTIVE`` shows. For example, a sequencer that falls to idle in
mid-run ends the run in the guard's view, so the result reads BIST fault and
the sequencer's report is low, but a ``RUN`` write is still refused on
``run_lock`` alone until the self-check decides.

``LOG_CLEAR`` is the exception and waits only for the run itself
(``run_clear_locked``). Under the guard's lock it is accepted, and the guard
then clears only the diagnostic part of the log, so ``RESULT``, ``CAUSE`` and
``STATUS.ERROR`` keep their values and ``START`` stays refused. ``START`` also
needs ``guard_access_log.result`` to be 0 as the guard shows it in that
cycle, so a ``START`` in the same cycle as the other side's ``LOG_CLEAR`` is
refused. ``ABORT`` with no run active is accepted and sends no pulse.
``STATUS.ISOLATED`` is the isolation unit's report ORed with
``log_t.safe_hold``.
``CTRL`` written with 0 is accepted and does nothing, and a write with more
than one of its 32 bits set is refused. Reserved bits of a configuration
write are dropped, and the legality checks look at the fields only, so an
``MFG_OVR_COUNT`` write of 0x19 is refused and one of 0x18 sets the count to
8. The watchdog checks compare the 16-bit field with the package minimums
(``WDOG_QCH_MIN``, ``WDOG_OTP_MIN`` and ``WDOG_RESET_MIN`` of 16,
``WDOG_PROGRESS_MIN`` of 64), so a ``WDOG_PROGRESS`` write of 0x0001_0000
is refused because its field is 0.

``TP_ENABLE`` is a configuration register like ``MODE``. It takes the low
16 bits of an accepted write, the run lock holds it, and an ownership take
clears it before the write is applied. Its flops drive ``access_unit_tp``,
which the sequencer copies to ``tp_en`` at the first window of a
manufacturing run. ``TP_APPLIED`` reads ``seq_access_status.tp_applied``,
the word on ``tp_en`` in that cycle, so software can see which word a BIST
interval committed.

Every register with fields has a packed struct in ``uvl_pkg``
(``reg_status_t``, ``reg_run_t``, ``reg_wdog_t``, ``reg_tp_t`` and so on)
with the field names of the register map and of the C header
``uvl_regs.h``. The register file builds each read word from its struct and
decodes each written word through it, and the case items are named word
addresses (``WordRun``, ``WordTpEnable``). The ``CTRL`` bit ``RELEASE`` is the field
``release_owner``, because ``release`` is a keyword. Registers that are one
word (``CAUSE``, ``SIG_LO``, ``FIFO_POP``, the masks) have no struct.

Commands leave through ``access_unit_cmd`` as registered one-cycle pulses.
``requester`` names the side whose ``START`` or ``ABORT`` was accepted.
``RESULT`` and the ``CLASS`` nibbles are the log's 4-bit ``result_e`` codes
as they are, so the register file decodes no code other than 0 (for
``STATUS.START_BLOCKED`` and ``START``) and running (for the lock).
``STATUS.START_BLOCKED`` is 1 while ``RESULT`` is not 0 or the log's error
is set, so a stuck result bit that turns a fail into none still blocks a
``START`` that would overwrite it. The ``MFG_*``
registers drive ``access_xmask_mfg`` straight from their flops.

Diagnostic views
""""""""""""""""

``DIAG_RUN`` to ``FIFO_POP`` show ``diag_access_t`` from ``uvl_diag``, with
the head fields forced to 0 while ``head_valid`` is low. A served read of
``FIFO_POP`` that finds an entry raises ``access_diag_t.pop`` in the same
cycle, from the request itself, so ``uvl_diag`` removes the head at the end
of the cycle whose head was read. A registered pop would be one cycle late,
and a TAP read served in that cycle would return the same head again. A read
of an empty FIFO sends no pop, so an entry pushed in that cycle stays.
A read of ``FIFO_POP`` from the side that does not own the block, while the
other side does, is refused in ``serve`` like a write, so it returns 0 with
``PSLVERR`` or ``ERROR`` and sends no pop. Because a TAP request that meets
APB is served one cycle later, it sees the head that the APB pop left.

TAP
"""

The controller uses the customary 4-bit state encoding, and its strobes name
the current state. The instruction and the shift registers act on the rising
edge that leaves a state, which no port can tell apart from the falling edge
inside it. ``REG_ACCESS`` is the exception, because a tester may stop ``tck``
low in Update-DR and expects the access to start. We therefore hand the
request to the handshake, whose ``tck`` side runs on the falling edge, so the
request level rises at the falling edge in Update-DR. Every rising edge in
Test-Logic-Reset loads ``IDCODE``. ``tap_tdo`` and ``tap_tdo_en`` come from
falling-edge flops fed from the state and the selected register's bit 0, with
``tap_tdo`` forced to 0 outside Shift-IR and Shift-DR.

``trst_n`` resets every ``tck`` flop asynchronously. The controller also waits
for a two-stage reset synchronizer on ``tck`` (``u_ctrl_rst_sync``), whose
output it takes as a synchronous hold. It therefore stays in Test-Logic-Reset
for the first two rising edges after ``trst_n`` rises, whatever ``tap_tms``
is, and steps on the third. We use the synchronizer as a hold rather than as
the controller's reset so that ``trst_n`` still reaches the state flops
directly.

``REG_ACCESS`` shifts ``{WRITE, ADDR, WDATA}`` with ``WDATA`` bit 0 nearest
``tap_tdo``. Capture-DR loads the status below and keeps the ``BUSY`` bit it
captured in ``access_poll_busy_q``. Update-DR offers the request only if that
bit is 0, and otherwise sets ``OVERRUN`` and offers nothing, even if the
access in flight has completed since the capture. A scan that polls ``BUSY``
therefore never replaces the answer it is waiting for. Because ``BUSY`` can
only rise through this scan's own update, an offered request always finds the
handshake idle.

.. list-table::
   :header-rows: 1

   * - Bits
     - Captured value
   * - [31:0]
     - ``RDATA``, the handshake's held response
   * - [32]
     - ``ERROR``, the same
   * - [33]
     - ``BUSY``, the handshake's busy level
   * - [34]
     - ``OVERRUN``, cleared by this capture
   * - [44:35]
     - 0

The handshake raises the request level at the falling edge in Update-DR. On
the ``clk`` side the rising request passes two synchronizer stages, may wait
one cycle behind APB, and is answered in the cycle it is served. The
acknowledge rises one cycle after the answer is loaded. That is at most six
``clk`` cycles (about 19 ns). The
acknowledge synchronizer runs on the rising edge of ``tck`` and the answer is
taken on a falling edge. Counting the rising edge that leaves Update-DR as
the first, at 40 MHz the acknowledge is in the synchronizer by the second, and
the answer is taken on the falling edge after the third. The Capture-DR after
two cycles in Run-Test/Idle acts on the fifth, which leaves one edge for a
synchronizer that resolves late. ``dv/unit/tap`` runs its 40 MHz cases with
exactly two idle cycles.

The handshake wrapper answers only once the consumer gives ``clk_rsp_valid``,
because the register file may serve the request one cycle after it arrives.
The ``clk`` request synchronizer has no reset and keeps sampling through
``rst_n``. The edge detector resets to "seen", so a request that was already
high when ``rst_n`` was released is acknowledged without execution, and one
raised after the release is served. In the top level, which releases the
controller through its own two-stage synchronizer, a request raised after the
first ``clk`` edge that sees ``rst_n`` high is served.

The answer word on the ``clk`` side has no reset and is loaded only when an
access executes, that is while the acknowledge is low and the ``tck`` side is
waiting. It is therefore stable whenever the ``tck`` side can sample it, even
across ``rst_n``. A reset-to-1 flag (``clk_tck_rsp_stale_q``) marks a word
that does not belong to the current request. It is set by ``rst_n`` and
cleared by the next execution, and the ``tck`` side answers ``RSP_STALE``
(``ERROR`` set, ``RDATA`` 0) when it is set.

Every level that crosses between the two clocks passes a ``uvl_sync``: the
request, the acknowledge and the stale flag. The flag is the one level that
changes asynchronously, because ``rst_n`` sets it at any moment, so the
``tck`` side takes it from its own synchronizer (``u_stale_sync``, reset to
stale by ``trst_n``) together with the word. Two synchronizers can resolve a
change of the same edge on different ``tck`` edges, so the acknowledge rises
one ``clk`` cycle after the answer word and the flag are loaded. By the time
the acknowledge synchronizer shows a new acknowledge, the flag synchronizer
shows the flag that went with it. A later ``rst_n`` can still set the flag
while the acknowledge crosses. The ``tck`` side then takes either the old
flag with the word, which ``rst_n`` does not touch, or the set flag, so the
answer is the complete answer of an access that executed before the reset or
``ERROR`` with ``RDATA`` 0, never a mix. The checker's
``a_answer_settled_before_ack`` asserts that word and flag are stable in the
cycle the acknowledge rises, and ``a_answer_stable_to_capture`` that the
word does not move between the first synchronizer stage seeing the
acknowledge and the capture.

``trst_n`` resets the controller, the instruction, the shift registers,
``OVERRUN`` and the ``tck`` side of the handshake, which clears ``BUSY``,
``ERROR`` and ``RDATA``. A request that ``trst_n`` cut short is executed on
the ``clk`` side once or not at all, and its answer is dropped.

Tests
^^^^^

``dv/unit/store`` runs a behavioural OTP with its own SECDED encoder, random
latency, stray answers, corrupted and failed words and a stuck address bit,
against a sequencer model with random release delays. It checks every
presented record field by field, the request order and the stage limit,
``otp_wait`` each cycle and the error pulses of each case. Records carry a
random 16-bit test-point word, which must come out on ``head.tp_word`` after a
single-bit error in each of the 72 code positions of word 11, and two
double-bit errors in word 11 stop the fetch at their record. For the tables a
window model of the sequencer drives ``unload_next`` and the unload tag and
waits for ``unload_ready``, and a model of the X-mask stage checks at every
pattern start that the stage holds exactly the image's entries of that
pattern. It covers dense and sparse tables, one pattern per interval, entries
on the last pattern only, a slow OTP that makes windows wait, diagnostic
re-runs with and without a table, retries in mid-interval, each kind of
broken table, an uncorrectable table and diagnostic word, the read budget
above, and a start in manufacturing mode. Case ``table_rate`` runs two
intervals of eight patterns with eight entries each at an OTP that answers
every 47 cycles, checks that no word of the second record is read before the
table words that the stage and the hold can take, and that no window past
the second of an interval waits. Case ``error_ready`` names a pattern in the
second cycle of an OTP error and expects no ``unload_ready``. The top-up cases (``topup_records``,
``topup_word``, ``topup_length``, ``leftover``, ``stream_errors``,
``stream_order``, ``stream_priority``, ``stream_prefetch``,
``stream_flush``, ``stream_retry`` and ``stream_slow``) read version 0x02
images against a decompressor model that pops at random, and check every
stream word, its parity and last flag in order at the head, each illegal
word 12 and each length one word off, left-over bits, stream read errors,
the read order, prefetch across the end of a stream, flushes with reads in
flight and a full or empty buffer, and retries and re-runs that restart the
streams. ``dv/unit/access``
drives ``uvl_access`` over APB and a second ``uvl_access_regs`` on both ports,
and predicts every answer, the configuration, its complement, the
manufacturing registers, every command and every FIFO pop from a register
model, with small sequencer and log models answering the commands. Directed
cases write each watchdog one below and exactly at its minimum, write
``TP_ENABLE`` with reserved bits set, under the run lock, from the side that
does not own the block and from both sides in one cycle, and take ownership
over a nonzero ``TP_ENABLE``, and random traffic reads ``TP_APPLIED`` against
a random word. The log model holds the guard's lock for up to 150 cycles
after a quarter of the runs, with a BIST fault logged, and now and then moves
on to the safe state until reset. Directed cases hold the guard's lock with
the sequencer idle and the log clear, and write every configuration
register, ``START``, ``RELEASE``, ``LOG_CLEAR`` and ``ABORT`` from APB and
from the TAP port. APB repeats the configuration writes, ``RELEASE`` and
``LOG_CLEAR`` with a BIST fault logged and in the safe state, and both sides
repeat the configuration writes once the lock has dropped. Further cases
read ``RESULT``, ``STATUS`` and both ``CLASS`` registers with each of the 16
values of the 4-bit code. Its two-port bench sends APB and TAP requests in
the same cycle and in consecutive cycles, so a TAP request waits behind APB,
and its model serves the TAP one cycle later. Both start from random state, reset in mid-traffic
and access in the first cycle after reset.

``dv/unit/tap`` drives ``uvl_access`` bit by bit from a JTAG driver with its
own state model, which checks ``tap_tdo_en`` and ``tap_tdo`` in every
``tck`` cycle. It covers the instruction capture, ``IDCODE`` after each kind
of reset, ``BYPASS`` for several codes, scans paused through Exit2, the TMS
reset, ``REG_ACCESS`` reads and writes with every refusal rule from both
sides, the manufacturing and FIFO registers with the ``FIFO_POP`` ownership
rule, ``OVERRUN`` with ``clk`` stopped, the poll rule with an access that
completes between the capture and the update, ``tck`` stopped low in
Update-DR for a write and for a ``START`` met by ``rst_n``, a request held
through ``rst_n``, the guard's lock against each configuration register,
``START``, ``RELEASE``, ``LOG_CLEAR`` and ``ABORT`` from both sides, every
defined ``RESULT`` and ``CLASS`` code against the code table, the two edges
in Test-Logic-Reset after ``trst_n``,
``trst_n`` at rest and in mid-access at random delays, and ``tck`` at 40 MHz,
250 MHz and 8 MHz. At 250 MHz an access takes more than the two idle
cycles, so each scan that starts an access waits 100 ns, and the bench
checks that no access scan met ``BUSY``. ``dv/unit/wrap`` pulses ``rst_n`` at
eight points, a quarter ``tck`` period apart, while an acknowledge crosses to
``tck``, and at four points, a quarter ``clk`` period apart, in the cycle
between the answer and the acknowledge, and accepts only the whole answer or
``RSP_STALE``.
