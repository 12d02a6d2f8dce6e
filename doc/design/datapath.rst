Datapath
~~~~~~~~

The datapath is five units with no state machine among them. ``uvl_prpg``
fills the chains, with ``uvl_decomp`` feeding the tester channels into it in
manufacturing mode, and ``uvl_xmask``, ``uvl_compact`` and ``uvl_misr`` take
the responses apart again. Every flop runs on ``clk``. The registers that
take a new value from outside load only on a sequencer strobe or on a valid
bit that travels with the data, and the compactor's later stages simply
follow its response register, so the slot timing lives entirely in
``uvl_seq``. The deepest logic between two flops is the parity check of the
compactor's response register: a 512-input XOR tree (nine gate levels), the
compare with its parity bit and the OR of seven checks into the error flop,
about 14 levels in all. By that count it fits one 320 MHz cycle on ASAP7, but
``make synth`` and ``make pnr`` have not been rerun since the check was added.

.. list-table:: Edges of one shift ``k`` with shift edge ``e``
   :header-rows: 1

   * - Edge
     - ``uvl_prpg``
     - ``uvl_xmask``
     - ``uvl_compact``
     - ``uvl_misr``
   * - ``e-1`` (``sample``)
     -
     - active mask reloads if the tag starts a pattern
     - stage 0 registers ``chain_so`` and the tag
     -
   * - ``e``
     -
     -
     - stage 1 registers the 64 MISR inputs and the 32 group parities
     -
   * - ``e+1``
     - ``uvl_decomp`` registers ``tester_si`` (manufacturing mode)
     -
     - stage 2 registers the 8 tester values
     - fold, snapshot if ``slot_last``
   * - ``e+2`` (``step``)
     - ``chain_si`` for shift ``k+1``, ring steps
     -
     -
     -

uvl_prpg
^^^^^^^^

The ring is a 64-bit Galois register that multiplies by ``x`` modulo the PRPG
polynomial. Three strobes load it: ``clear`` to zero, ``reseed`` with
``seq_prpg_t.seed``, and ``step``. The sequencer never raises two together
(the checker asserts it). At a step the ring takes its stepped value XORed
with ``decomp_prpg_t.inject`` when ``valid`` is set. Injection without a step
is ignored.

At a BIST step ``chain_si`` takes the phase-shifter output of the ring state
before the step, so the ring runs one step ahead of the chains. The reseed
therefore comes before an extra step that prepares shift 0, and that step puts
the phase shift of the seed on the chains. In manufacturing mode the ring
cannot run ahead, because the channel bits of a slot arrive only one edge
before its step. A step with ``valid`` set (a decompressor step) therefore
loads ``chain_si`` from the phase shift of the injected next state. The mux
sits in front of the phase shifter, so the deepest path is the feedback XOR,
the injection XOR, the mux and the two XOR levels of a three-input phase
shifter row, all inside one cycle.

Each chain input is the XOR of the three ring bits that ``ps_tap`` reads from
the phase-shifter table. Every ring bit drives exactly 24 of these XORs. A
64-chain group whose ``hold_groups`` bit is set keeps its ``chain_si`` at a
step. The ring is reset to zero, so the parity pair agrees from the first
cycle. ``chain_si`` has no reset. Every run loads all 512 bits at the unheld
step after its reseed, or at its first decompressor step, before its first
shift edge, so no run can see a reset value. Release 1.1 reset these flops,
and a reset pin stuck inactive was one of the PRPG's faults that no run can
find.

The parity duplicate is one flop. At a step it takes its own value XORed with
``R[63]`` (the bit the shift drops, since the polynomial has even weight) and
with the parity of the injected word. A clear loads 0 and a reseed loads the
parity of the seed. The actual parity is the XOR of the 64 ring flops.
Building the prediction on the predicted flop rather than on the actual
parity means that a flipped ring bit keeps the pair apart until the next
clear or reseed, so the guard cannot miss it between two compares.

uvl_decomp
^^^^^^^^^^

The decompressor is eight flops and a valid flop. ``seq_decomp_sample``
loads ``tester_si`` into the channel register at ``E_n+1`` of every warm-up
and shift slot, and the valid flop follows it by one cycle, so
``decomp_prpg_t.valid`` is high in the cycle of the ring step at ``E_n+2``.
``inject`` is pure wiring from the channel register: channel ``c`` drives
ring bits ``8c`` and ``8c+4`` (``INJECT_STRIDE`` and ``INJECT_OFFSET``). The
register holds its value between samples, and nothing is injected in a
capture slot because no sample comes there.

In a top-up interval the same register takes its bits from the unpacker
instead. The unpacker holds one stream word with its parity bit and last
flag, and takes the stream buffer's head (``decomp_store_t.pop``) whenever it
holds none. Each ``seq_decomp_t.stream_step`` loads bits ``[C-1:0]`` of the
word into channels 0 to ``C-1`` of the register, with channels ``C`` to 7 at
0, and shifts the word down by ``C``. We shift rather than index with a bit
pointer, so a slice is always the low bits and each word bit costs one
four-way mux. A 7-bit pointer counts the bits taken. The valid flop follows
the step as it follows a sample, so the slice enters the ring in the cycle of
the ring step that the sequencer placed one cycle later.

The unpacker leaves a word after its last ``C`` bits, and leaves the
stream's last word at the step marked ``stream_last``, whatever bits are left
in it. A last word whose bits run out before that step is kept with no bits,
so the next stream's first word stays in the buffer and the unpacker is not
ready again until a flush. It therefore never takes a word of the next
stream before it has left the last word of the current one at the last slot.
With ``C = 2``, ``L = 200`` and ``D = 3``, for example, the interval takes
19 words, 32 slots from each of words 0 to 17 and 24 slots from word 18,
whose bits 48 to 63 are never injected.

``decomp_seq_t.ready`` is a flop computed from the unpacker's next state. It
is high when the unpacker will hold two slices, or one slice and a next word
of the same stream at the buffer's head, or one slice of the stream's last
word, which can only be the last slot's. The sequencer decides the next slot
while the step of the previous one may still be on its way, so a single
slice would not be enough. A pseudo-random interval has ``C = 0`` toward the
decompressor, which is never ready.

For the guard, ``decomp_guard_t.word_done`` is high with the slice that
leaves a word, with the word's parity bit and last flag, and ``flush`` with
the flush. A flush empties the unpacker and drops a slice that was loaded
just before it, so the exit's flush cycle, in which the ring no longer steps,
injects nothing.

uvl_xmask
^^^^^^^^^

The mask has three parts: the shadow of the interval base, the override
stage and the active mask that ``uvl_compact`` reads.

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Loaded by
   * - shadow
     - 512
     - ``seq_xmask_t.commit`` with the store's mask base (``store_xmask_base``)
   * - stage key (interval, pattern) and valid
     - 13
     - ``store_xmask_t.push``, emptied by ``clear`` or when its pattern starts
   * - stage words and group bits
     - 8 x 64 + 8
     - ``store_xmask_t.push`` writes the word of the entry's group
   * - run pattern number
     - 12
     - every cycle, ``interval * P + pattern`` of the tag
   * - active (``xmask_compact_mask``)
     - 512
     - every pattern start

A pattern start is a ``sample`` whose tag has ``unload_valid`` and
``slot_first``. At each one the active mask reloads. In BIST mode it takes the
shadow, and if the stage holds the starting pattern (same interval and
pattern) the stage's words replace the base in their groups and the stage
empties. A pattern without entries therefore gets the plain base, so an
override is undone at the next pattern start without any restore logic. In
manufacturing mode the active mask takes ``access_xmask_t.mask`` with the
words of the register entries ``0`` to ``override_count - 1`` whose pattern
equals the registered run pattern number, where a later entry overwrites an
earlier one in the same group. The tag is decided three cycles before its
sample and holds, so the registered run pattern number is current at every
sample (the checker asserts the tag is stable at a sample).

The stage is sized for one pattern, because a table allows at most eight
entries per pattern, one per group. ``uvl_store`` pushes an entry only when
the stage is empty or already holds that entry's pattern, and keeps the next
entry in its own hold register until then, so the stage is never overwritten
before its pattern starts. The look-ahead that tells the store a pattern is
complete is that one held entry.

The shadow must hold the base of the interval being unloaded at every
pattern start of that interval, because every start reloads from it. The
sequencer commits interval ``i+1``'s base at the capture of window
``(i+1)*P``, after the start of interval ``i``'s last pattern, so this holds.
An earlier commit would leak the next base into the current interval's
patterns. When a commit and a pattern start fall on one edge the active mask
takes the old shadow.

uvl_compact
^^^^^^^^^^^

Stage 0 registers ``chain_so`` (512 flops with ``sample`` as enable) and the
tag. Stage 1 masks the responses and folds them into 64 bits through the
``cp_tap`` columns of the compactor table, and into 32 group parities (the
XOR of the 16 masked bits of chains ``16k`` to ``16k+15``). Every chain has
three distinct MISR inputs and every MISR input collects 24 chains.
``compact_misr_t`` and ``compact_diag_t`` carry word, parities and tag from
the same sample two edges after it, with the same valid bit. The response and
word registers are not reset, because the MISR and the diagnostics read them
only with the valid bit, and their parity checks (below) wait for the first
load.

Only stage 0 has a load enable. The enable is what gives ``chain_so`` its
two-cycle path (the multicycle in the SDC), so the register must hold between
samples. Stages 1 and 2 load in every cycle. The MISR, the diagnostics and
the delay line take them only with the valid bit, one and two cycles after a
sample, and in those cycles they hold that sample's values with or without an
enable. Between samples they follow the held stage 0 register. Release 1.1
still had enables on them, and we removed those because no run could ever
observe them, while each added a hold path that a fault could sit in unseen.

``compact_misr_t.parity`` is the XOR of the 32 registered group parities.
Because every column has three inputs, a fault-free word has exactly this
parity, but the two come through separate XOR trees and separate registers.
The MISR uses it as the word's parity in its own prediction, and the
compactor checks the word against it in every cycle (below), so a stuck node
in a column tree or in the group parity tree shows up as a MISR parity error
(cause 13) instead of only as a signature mismatch, in both modes. Faults in
front of the split (the mask gates) reach both trees alike and are left to
the signature, or in manufacturing mode to the tester's compare.

Stage 2 folds the 64 bits into the 8 tester values through ``tester_tap``. In
manufacturing mode a value whose tag has ``unload_valid`` enters an 8-stage
delay line and is loaded into ``tester_so`` eight cycles later, where it
stays for four cycles and then drops to 0 unless the next value replaces it.
For the response sampled at ``E_n - 1`` that puts it on ``tester_so`` from
``E_n + 10`` (``E_(n+2) + 2``) to ``E_(n+3) + 2``. Both XOR trees are
registered before and after, so the latency is fixed. ``seq_tester_t.sync``
loads ``0xA5``, or ``0x5A`` with ``odd``, into the same register with the same
four-cycle hold, at ``E_n + 2`` of each warm-up slot. Stage 2 and the delay
line run in BIST mode as well, so that their parity checks see data, but
there neither a delay-line value nor a sync word is loaded, and ``tester_so``
stays 0.

Every register of the pipeline has a parity bit that is predicted in front
of it and loaded with it. In every cycle of both modes the XOR of the
register is compared with its parity bit, and any difference sets
``compact_misr_t.check_error`` on the next edge. The flag stays set until
``rst_n``, and ``uvl_misr`` takes it into its own parity error, so a BIST
run and a manufacturing run alike end as a BIST fault with cause 13.

.. list-table::
   :header-rows: 1

   * - Register
     - Parity bit predicted from
   * - stage 0 responses (512)
     - the XOR of ``chain_so``, loaded with the same ``sample`` enable
   * - stage 0 tag
     - the XOR of the sequencer's tag, with the same enable
   * - stage 1 word (64)
     - the XOR of the 32 registered group parities
   * - stage 1 tag
     - the stage 0 tag parity
   * - stage 2 tester values (8)
     - the stage 1 group parities, through the same XOR as the word's
   * - delay line (8 x 8)
     - the stage 2 parity, shifted beside the data
   * - ``tester_so``
     - the parity at the end of the delay line, 0 for a sync word (both have
       even parity) and for the cleared register
   * - MISR snapshot tag
     - ``compact_misr_t.tag_parity``, the stage 1 tag parity

The stage 0 prediction is a 512-input XOR tree in front of the register.
``chain_so`` reaches the block 1,560 ps into the cycle and has two cycles, so
the nine extra gate levels fit easily and we did not need to move the
prediction to stage 1. The delay line is checked only at its end. It shifts
in every cycle, so a wrong bit anywhere in it reaches the end within eight
cycles. The data registers are not reset, and until their first load after
``rst_n`` they hold values that do not match their parity bits (X in a
4-state simulation). A loaded flag, set by the first sample and shifted down
the stages with the data, therefore holds off each of those checks until its
register has been loaded.

Some faults stay outside these checks. A stuck loaded flag at 0 switches its
check off. The control of ``tester_so`` (the valid bits of the delay line,
the show counter and the sync select) only ever loads consistent values, so
in a BIST run, which never reads ``tester_so``, a fault there is not seen.
The mask gates were discussed above.

Phase-shifter and compactor tables
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The first version built both tables from offsets that moved with the chain
index, so chain ``r+1`` of a group used the ring bits of chain ``r`` shifted
up by one. The ring multiplies by ``x``, and away from the feedback taps that
shift is exactly one step of the ring, so chain ``r+1`` carried chain ``r``'s
sequence one step later. A 64-chain group held only about 80 independent
bits per pattern, the fault coverage depended on the stitching order (3.95
points of stuck-at lost with name-ordered chains) and in manufacturing mode
some cubes could not be encoded at all, because chain 286 repeated chain 285.
Counted on that table, 5,508 pairs of chains repeated each other within 2,000
ring steps. The compactor had the same fault on the unload side. The column
of chain ``r+1`` was ``x`` times the column of chain ``r``, and the MISR
computes ``x * M + c``, so an error on chain ``r`` at shift ``t`` and one on
chain ``r+1`` at shift ``t+1`` cancelled exactly. 488 neighbouring pairs
cancelled one shift apart, and 8,716 pairs of chains and offsets cancelled
within one 200-shift unload.

The tables are now drawn by ``scripts/gen_tables.py`` (``make tables``) and
written into ``uvl_table_pkg`` and the model's ``uvl_tables.h``. The
generator starts from a shuffled pool that holds every bit 24 times, so the
load on each ring bit and each MISR input is exactly the mean, as it was
with the offset formulas. It then trades single taps between rows until
every row has three distinct bits (and, for the compactor, three distinct
residues modulo 8) and no two rows are translates of each other. Translates are what made the old
tables fail, and they meet after a few steps of either register. Finally it
proves the separation by brute force. For the phase shifter it advances all
512 linear forms one ring step at a time for 51,200 steps and looks each one
up among the original forms. For the compactor it multiplies each column by
``x`` 200 times and does the same. Rows of a pair that meets are traded
again and the proof is repeated. With the fixed seed the first phase-shifter
draw had two meetings (the closest 4 steps apart), the second draw held, and
the first compactor draw held. A run takes about 45 seconds, and
``make tables-check`` redraws and compares the result with the committed
files.

Because the loads are unchanged, the XOR trees keep their shape (three inputs
per chain, 24 per MISR input, 24 loads per ring bit), although the wiring is
no longer regular. ``make synth`` has not been rerun with the new tables.

The galois check proves the same properties another way, so that a fault in
the generator does not hide a fault in the tables. A linear form ``L`` on the
ring has exactly one field element ``beta`` with ``L(R) = Tr(beta * R)``,
found by solving against the trace matrix of the polynomial basis. Advancing
the form by ``d`` steps multiplies ``beta`` by ``x^d``, so chain ``i``
advanced by ``d`` equals chain ``j`` exactly when
``log(beta_j) - log(beta_i) = d`` modulo ``2^64 - 1``. The check takes the
discrete logarithms of all 512 ``beta`` (Pohlig-Hellman, since
``2^64 - 1`` has no prime factor above 6,700,417), sorts them, and the
smallest cyclic gap is the closest pair. The columns are field elements of
the MISR field already, and the same gap test applies with 200 as the bound.
To show that the method really finds a meeting, the check also plants a copy
of chain 0 advanced by 777 ring steps, and of column 0 multiplied by
``x^150``, and expects exactly those offsets back. The closest pairs are
84,099,668,584,799 ring steps and 105,491,498,941,968 shifts, about what
random forms give (``(2^64 - 1) / 512^2`` is about 7 x 10^13). The whole
check takes about a minute.

Note that the separation is a statement about two errors. Three or more error
bits can still cancel, as in any MISR, with a probability of about 2^-64.

uvl_misr
^^^^^^^^

The MISR folds when ``compact_misr_t.valid`` and ``tag.unload_valid`` are both
set, as ``M' = x * M + c`` modulo the MISR polynomial. A fold whose tag has
``pattern_first`` and ``slot_first`` starts from zero instead of ``M``. The
fold with ``slot_last`` also loads a snapshot register with the new value and
the tag, and raises ``misr_guard_t.sig_valid`` for one cycle. The snapshot
holds until the next one, so the guard sees the signature of every pattern,
and compares it when ``pattern_last`` is set.

The parity duplicate follows the same rule as in the ring generator: the
predicted flop takes its own value XORed with ``M[63]`` and the parity of the
input word at every fold, and 0 XOR the word's parity at a restart. The word's
parity is ``compact_misr_t.parity`` from the compactor, not the XOR of the
word itself. The actual parity is compared with it in every cycle, and a
difference sets ``parity_error`` on the next edge. ``parity_error`` then
stays set until ``rst_n``, so a restart that brings the pair back into
agreement does not hide the fault.

The snapshot carries a parity flop of its own, loaded with the predicted
parity of the new value whenever the snapshot loads. Its mismatch with the
XOR of the snapshot sets ``parity_error`` as well. The guard and the
diagnostics read the snapshot in the cycle after its load, so a fault in the
snapshot's hold path never changes a result and would otherwise stay latent.

The snapshot tag has a parity flop too, loaded with
``compact_misr_t.tag_parity``, and a mismatch sets ``parity_error`` in the
same way. So does ``compact_misr_t.check_error``, the compactor's own check.
The fold stays in BIST mode only, but these inputs of ``parity_error`` work
in both modes, so the guard sees a compactor fault in a manufacturing run as
well.

Verification
^^^^^^^^^^^^

Each unit has its own testbench in ``dv/unit``. The expected values are
computed in the testbench from the formulas in the interface specification
(section Datapath): polynomial products reduced by long division, the
phase-shifter and compactor tables as the specified constants, and the window
schedule of the unit contracts. Each test runs with resets in mid-traffic and an access in the
first cycle after reset.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``prpg``
     - ring in every cycle and every ``chain_si`` bit once it has been loaded
       after reset, ``x^64`` from seed 1,
       reseed and clear in mid-stream, hold groups, injection with the chains
       from the injected state, the parity pair in every cycle, the ring
       against ``seed * x^n mod p(x)``, and no chain repeating another chain
       on ``chain_si`` within 2,000 steps
   * - ``decomp``
     - ``uvl_decomp`` with the real ring generator on the manufacturing slot
       schedule, each channel alone on its two ring bits, random channel
       words changing outside the sample window, capture slots without
       injection, and resets in mid-traffic. The stream cases drive stream
       steps on the sequencer's slot timing from a four-word buffer model:
       every ``C`` over several words and streams back to back
       (``stream_channels``), a slow source that makes slots wait
       (``stream_slow``), the last slot leaving a partial last word
       (``stream_last``), a last word that runs out before the last slot and
       keeps the next stream out until a flush (``stream_run_out``), and
       flushes with a word held, a slice in flight and an empty unpacker
       (``stream_flush``)
   * - ``xmask``
     - after every valid sample the mask that the specification gives for the
       tag's pattern, with up to eight overrides per pattern, overrides on
       consecutive patterns and on each interval's last pattern, ``P = 1``,
       commits moved to the window of the last pattern or onto the start
       edge, unload-invalid samples carrying first flags, and manufacturing
       runs with register entries that meet on one pattern and group
   * - ``compact``
     - a single-chain error on each of the 512 chains reaching exactly its
       column, masked chains with random values, word, word parity, group
       parities, tag and tag parity of random traffic at the stated latency,
       ``tester_so`` 0 in BIST mode, manufacturing runs where every edge of
       ``tester_so`` is checked against the sync words and the tester values
       of the slot grid, no check error in any of these, and one bit of each
       of the 14 checked registers and parity bits flipped in each mode,
       reported on the next edge (within eight cycles for the delay line)
       and kept until reset
   * - ``misr``
     - folds and snapshots, restart at interval start, invalid words
       ignored, two chain errors in one unload leaving a nonzero signature
       (every neighbouring pair one shift apart in both orders, and 300
       random pairs at offsets up to 199), a word whose compactor parity is
       wrong, a forced snapshot flop and a forced MISR flop, each reported on
       the next edge and kept until reset, and the compactor's check error, a
       snapshot tag with a wrong parity and a forced snapshot tag or tag
       parity flop, each in both modes
