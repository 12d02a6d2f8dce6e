Diagnostics
~~~~~~~~~~~

``uvl_diag`` checks the patterns of a diagnostic re-run one by one and logs
the failing ones in the fail FIFO. The guard orders the re-run and the
sequencer runs it like a retry, with ``diag`` set in the unload tag. The MISR
then restarts at every pattern and hands over one signature per pattern, and
``uvl_diag`` compares each of them, together with the 32 group parities of
the same pattern, with the pattern's word of the diagnostic table.

.. list-table::
   :header-rows: 1

   * - Port
     - From or to
     - Use
   * - ``compact_diag_parity`` (``compact_diag_t``)
     - ``uvl_compact``
     - group parities of one masked shift, aligned with ``compact_misr_t``
   * - ``misr_guard_sig`` (``misr_guard_t``)
     - ``uvl_misr``
     - pattern signature at ``sig_valid``
   * - ``store_diag_word`` (``store_diag_t``)
     - ``uvl_store``
     - table word of one pattern, one-cycle valid
   * - ``guard_diag_ctrl`` (``guard_diag_t``)
     - ``uvl_guard``
     - interval that failed without a table, and the exit order
   * - ``access_diag_pop`` (``access_diag_t``)
     - ``uvl_access``
     - one-cycle pop per accepted read of ``FIFO_POP``
   * - ``access_unit_cmd.log_clear``
     - ``uvl_access``
     - empties the FIFO and clears the count and masks
   * - ``diag_access_status`` (``diag_access_t``)
     - ``uvl_access``
     - FIFO head, count, drop count and the three masks

Pattern check
^^^^^^^^^^^^^

Every valid, unload-valid shift with ``tag.diag`` folds its 32 parities into
the accumulators, and the first shift of a pattern (``slot_first``) folds
into zero. The accumulators hold the pattern's group parity ``G`` when the
MISR raises ``sig_valid``, one cycle after the last fold. In that cycle we
form ``F = M[31:0] XOR M[63:32]`` and ``G XOR word[63:32]``, and register the
result. A pattern fails when ``F`` differs from ``word[31:0]`` or any group
differs, and the entry ``{interval, pattern, G XOR word[63:32]}`` is pushed
in the next cycle, two cycles after ``sig_valid``.

``uvl_store`` stages the word of pattern ``p+1`` while ``p`` is still being
unloaded, so the words go into two slots chosen by the pattern's low bit. A
word arrives before the window that unloads its pattern starts, and the word
of ``p+2`` cannot arrive before ``p`` is compared, because it is read only
after the window of ``p+1`` has been decided. For example, in a re-run of
three patterns the words of patterns 0 and 1 can both be held while pattern 0
unloads, and the word of pattern 2 then replaces that of pattern 0 in slot 0.

Re-run summary
^^^^^^^^^^^^^^

A failing pattern marks the re-run, and a pattern with ``pattern_first``
starts a new re-run. At the result of the pattern with ``pattern_last`` we set
bit ``i`` of ``DIAG_RUN.RERUN`` and, if no pattern of the re-run failed, bit
``i`` of ``DIAG_CLEAN``. A re-run that an abort or a BIST fault cuts short
sets neither. Usually the sequencer stops its windows at a slot boundary and
the pattern with ``pattern_last`` never reaches its last shift, so no
signature of it arrives. With a short shift the last window can still finish,
though. With ``L = 1`` an abort taken during the boundary window's only shift
slot lets that slot complete, and the last signature still arrives. We
therefore take the last result only while
``guard_diag_t.exit_run`` is low. The guard raises it one cycle after it
takes the abort or the fault, and the result is registered one cycle after
``sig_valid``, so a cause taken up to the cycle of the last ``sig_valid``
leaves both bits clear. ``guard_diag_t.no_table`` sets bit ``i`` of
``DIAG_RUN.NO_TABLE``.

Fail FIFO
^^^^^^^^^

The FIFO holds 16 entries of 44 bits in flops behind the ``uvl_fifo``
wrapper. A pop meets the FIFO as it was before a push in the same cycle:

.. list-table::
   :header-rows: 1

   * - FIFO before the cycle
     - Pop
     - Push
     - Result
   * - empty
     - yes
     - yes
     - pop refused (the read returns 0), push kept, count 1
   * - 1 to 15 entries
     - yes
     - yes
     - oldest removed, push kept, count unchanged
   * - full
     - yes
     - yes
     - oldest removed, push kept, count 16
   * - full
     - no
     - yes
     - push dropped, ``DROPPED`` counts up to 0xFFFF and stays there

The wrapper takes a pop only with an entry held, and ``uvl_diag`` passes it a
push only when there is room or a pop in the same cycle. ``FIFO_HEAD`` reads
the head entry, which is forced to 0 while the FIFO is empty. ``LOG_CLEAR``
empties the FIFO and clears ``DROPPED`` and the three masks. It is refused
during a run, so it never meets a push.

Checks
^^^^^^

``uvl_diag_check`` asserts that the table word of every compared pattern is
staged with the right interval and pattern, that pushes come only from
failing patterns and drops only from a full FIFO without a pop, that a pop
finds an entry, that ``DROPPED`` never falls except at ``LOG_CLEAR`` and
counts every drop below saturation, that a clean bit never stands without its
re-run bit, that no summary bit is set while the exit order is in force, and
that the head reads 0 when empty. ``uvl_fifo_check`` asserts
no push into a full FIFO without a pop, no pop of an empty FIFO, a count
within 0 to 16 that follows every taken push and pop, and an empty FIFO after
a clear.

The unit testbench (``unit/diag``) plays re-runs of random responses,
signatures and table words, with one-shift and many-shift patterns, gaps and
traffic outside re-runs. It counts the group parities again from the raw
chain responses and keeps its own FIFO model. It fills the FIFO until it
drops, saturates the drop count, pops at every offset around a push with the
FIFO empty and full, clears the log, and resets in the middle of a re-run.
It also stops re-runs part way through a pattern, the last one included, as
an abort or a BIST fault does, and checks that neither mask bit is set, that
the entries already pushed stay, and that a later full re-run of the same
interval is judged on its own patterns only. Re-runs of one and two shifts
per pattern that finish their last unload with the exit order raised zero,
one and two cycles after the last ``sig_valid`` check that only the last of
these sets the bits.
At the top level the ``top/diag_*`` tests run diagnostic re-runs end to end
through the sequencer, the OTP tables and the registers.
