# Uvarovite-LBIST

Uvarovite-LBIST is an at-speed logic BIST and scan-compression controller for
one processor partition of 512 scan chains of 200 flops. A 64-bit ring
generator fills the chains through a phase shifter, the partition captures
with launch-on-capture pulses in two clock domains, and the responses are
X-masked, compacted from 512 to 64 bits and folded into a 64-bit MISR. A run
is up to 16 intervals of up to 256 patterns, each with its own seed, mask and
expected signature from OTP. The block quiesces and clamps the partition
before the first shift and hands it to the reset controller at the end, and
its self-checks are built to turn an internal fault into a reported BIST fault
or a failing signature rather than a pass. Test points in the partition,
switched per interval, bring the reference partition to both coverage
targets, and deterministic top-up intervals load test cubes compressed in
OTP through the decompressor. This is release 1.5, and the `VERSION`
register reads 1.5. Release 1.4 changed the encoding of `RESULT` and of the interval classes in
`CLASS_LO` and `CLASS_HI` to four-bit codes (see the register header), so
software written for earlier releases must be rebuilt against it.

```
 APB ──────────────┐                                ┌── safe_err_p/n
 TAP ── uvl_tap ───┴── uvl_access ── config, cmd ───┴── uvl_guard ── backstop ──┐
                         │    ▲                            ▲                    │
                 mfg masks    └── FIFO, DIAG_* ── uvl_diag │ counts, states,    │
                         │                          ▲      │ signatures         │
 OTP ── uvl_store ── record, overrides, diag words ─┤      │                    │
               │         │                          │      │                    │
               │      uvl_seq ── slot strobes, tag ─┼──────┘                    │
        stream buffer  │   ├── tp_en                │                           │
               │       │   └── uvl_occ ── part_clk_a, part_clk_b, tp_mode       │
               │       │       uvl_isol ── q_reqn, clamp_en, scan_en, rh_req ◄──┘
               ▼       ▼
 tester_si ──► uvl_decomp ── stream word parity, inject ──► uvl_guard
                  │
                  ▼  tester channels, or stream bits in BIST mode
              uvl_prpg ───────────────────────────────► chain_si[511:0]
 chain_so[511:0] ──► uvl_compact ◄── uvl_xmask
                        │  │  └── framing ─────────────► tester_so[7:0]
                        │  └── group parities ──► uvl_diag
                        ▼
                     uvl_misr ── signatures ──► uvl_guard, uvl_diag
```

## Features

- BIST runs of 1 to 16 intervals of 1 to 256 patterns, shift length 1 to 200,
  with load and unload overlapped and a flush window at the end.
- 64-bit ring generator (x^64 + x^63 + x^61 + x^60 + 1) with per-interval
  reseed and a three-tap phase shifter to 512 chains. The taps come from a
  generated table whose generator proves that no two chains carry the same
  sequence within 256 x 200 ring steps.
- Per-interval X-mask switched by the unload window tag, and per-pattern
  overrides of up to eight 64-chain groups from the record's OTP table,
  staged ahead and applied to exactly the unload of their pattern.
- Low-toggle shift: a per-pattern selection of held 64-chain groups from an
  8-bit selector seeded with the interval.
- 512-to-64 odd-fanout compactor and 64-to-8 tester output level, pipelined.
  Its columns come from the same generated table, proved free of two
  single-bit errors that cancel within one 200-shift unload, and every chain
  reaches three tester outputs. Every stage, the tester level, its delay line
  and the `tester_so` register carry a parity predicted in front of them and
  checked in every cycle of both modes, and so does the window tag up to the
  MISR's snapshot.
- 64-bit MISR (x^64 + x^4 + x^3 + x + 1) with an intermediate signature after
  every pattern and a parity-predicted duplicate. The prediction takes the
  word's parity from the compactor's group parities, and the snapshot carries
  a parity of its own.
- Manufacturing mode: eight sync slots for tester alignment, eight warm-up
  slots, continuous-flow injection of the 8 tester channels into the ring
  generator, tester outputs at a fixed two-slot latency on a gap-free slot
  grid, and masks and overrides from registers.
- Launch-on-capture with 1 to 4 pulses per domain, either order, stagger 0 to
  6 edges, glitch-free clock gating and the functional and test clock
  handover.
- Q-channel quiesce on every bus port with the quiesce cancel, clamp,
  pipelined scan enable, four-phase reset handoff and droop pause. A run
  lowers `q_reqn` only once every port is back in `Q_RUN`, waiting for it
  within `WDOG_QCH`, and every wait ignores the synchronized answers for two
  cycles after its own request edge, so a late answer to the last request
  never passes for the next one.
- OTP reader with SECDED (72,64) correction and counting, header and record
  checks, two-record staging with prefetch, override-table,
  diagnostic-word and top-up stream reads by the priority that the interface
  specification gives. A read left unanswered by one run holds the next
  run's reads until it is answered, within that run's `WDOG_OTP`.
- Guard: dual compare trees and two error rails with their own cause flops
  kept apart through synthesis, a complemented second copy of the cause path
  (check flops, compare valid, mode and sticky causes) that feeds rail B and
  is cross-checked every cycle, a filter that refuses a stuck `LOG_CLEAR`, an
  error pair that a `LOG_CLEAR` never drops while a check holds its cause, the
  complemented configuration copy, its own counts of shifts, patterns and
  intervals with over-length checks, the record index check, its own
  complemented copy of the low-toggle selection compared with the groups the
  PRPG holds at every step, the pulse counts, order and stagger of every
  capture train against the committed setting, four watchdogs with minimums
  above the block's own pauses and a pulse-gap timer, retry with the
  intermittent class and a bound on retry orders, the sticky log, one-hot
  state decoding in every control unit, a comparison of the run that the
  sequencer reports to the register file with its state, and its own path
  to the reset handoff, whose safe state `STATUS` shows as a run until
  `rst_n`. From a clamped run's end to that safe state, and in it,
  `LOG_CLEAR` clears only the diagnostic part of the log, and the register
  file refuses configuration writes and `START` on the guard's own lock.
- Result log: four-bit codes in which pass, intermittent and complete are
  two bits from every other code, a record of the ended run kept in two
  forms (the log's flag and its complement in the second copy) without
  which no pass code is shown, a bound of 32 idle cycles on a `RESULT` left
  at running, and `START` refused while the error is set as well as while
  `RESULT` is not 0.
- Deterministic top-up intervals: a record of a version 0x02 image has a
  word 12 with `D`, `C`, `STREAM_ADDR` and `STREAM_LEN`, checked when it is
  read. Patterns 0 to `D-1` of such an interval are loaded from the seed and
  a stream of OTP words, `C` bits (1, 2, 4 or 8 channels) per shift slot
  injected into the ring as in manufacturing mode, and the rest of the
  interval is a pseudo-random tail. The store reads the stream ahead into a
  buffer of four corrected words, ahead of every other read, and a shift
  slot that finds no stream bits waits at its boundary as for a record. The
  guard folds the injected bits of each word against a parity bit that
  travels with the word from the decoder (cause 22), and checks the words
  injected against its own slot count and its own copy of word 12 (cause
  23). `STREAM_STATUS` shows the progress of the stream. Images of version
  0x01 still run, with every interval pseudo-random.
- Test points: 16 group enables (`tp_en`) committed per interval from word 11
  of its record, or from `TP_ENABLE` in manufacturing mode, at the first
  shift of the interval's first window, and `tp_mode` from the clock
  controller, high only while the partition clocks are under test control.
  A test point acts only while both are high, so one stuck bit cannot touch a
  partition that runs functionally. The guard checks both outputs every
  cycle against its own copy of the word, which it loads at a commit edge
  placed from its own count of windows, checks the edge at which `tp_en`
  changes against the same count, and its safe state clears `tp_en` without
  the sequencer. The
  reference partition carries 211 points and meets both coverage targets.
- Diagnostics: a failing interval re-run with a per-pattern signature and 32
  group parities compared with the OTP table, and a 16-entry fail FIFO with a
  drop count.
- APB4 register view and an IEEE 1149.1 TAP (IDCODE, BYPASS and the
  `REG_ACCESS` data register) on one register file, with ownership, run lock
  and the refusal rules.

What is seen at the ports and registers is given in the
[interface specification](doc/interface.rst). The
[design](doc/design.rst) describes the units, the
[verification plan](doc/verification.rst) the tests, the
[implementation](doc/implementation.rst) document the layout, and the
[design review](doc/design_review.rst) its findings. Software sees the block
through the register header [sw/uvl_regs.h](sw/uvl_regs.h).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, `uvl_top.f` (shipped build) and `uvl_check.f` (bound checkers and cover checkers) |
| `rtl/wrap/` | clock gate, synchronizer, reset synchronizer, handshake and FIFO wrappers |
| `rtl/check/` | checker modules with the concurrent assertions, cover checkers with the cover properties, and their binds |
| `dv/unit/` | one self-checking testbench per unit |
| `dv/top/` | the C++ Verilator harness, partition and environment models, top-level tests |
| `dv/model/` | the C++ reference model, SECDED and OTP image builder, compressed-pattern and top-up solvers, galois check |
| `dv/tests/cases/` | the OpenOCD configuration and script of the TAP test |
| `dv/refpart/` | the reference partition for the fault-coverage targets |
| `dv/fault/` | the kyupy fault-simulation flow, its pattern dumper and self-test |
| `dv/selffault/` | the self-fault campaign on the block's own gate netlists |
| `dv/coverage/` | the coverage report, its exclusions with their reasons |
| `dv/formal/` | the SymbiYosys proofs and their wrappers |
| `dv/netlist/` | the netlist checks (top-level test on the synthesized netlist, start from X in Icarus) |
| `dv/mutants/` | the mutant table (deliberate test bugs), the operator list and the equivalence proofs |
| `syn/` | the Yosys elaboration check, the SDC, the OpenROAD flow configuration, and the layout report and pass check |
| `scripts/` | the table generator and the mutant draw and run scripts |
| `doc/` | specification, design (units in `doc/design/`), implementation, verification plan, design review, reference partition |
| `sw/` | the C register header |

## Build and test

The tools are Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`,
SymbiYosys and eqy, Verible, Icarus Verilog 13, g++, ccache and OpenOCD
(Debian packages), the OpenROAD flow scripts for layout, and Python 3.11 with
`galois` 0.4.11 and `kyupy` 0.0.5 from PyPI. The test command is `.ci/run`.
It installs the missing Debian packages and the two Python packages (the EDA
tools must already be on `PATH`) and then runs, with each target's time
printed:

```
make format-check
make lint
make elab
make formal      # beside make test
make test
make coverage    # merges the counts that make test left
make mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build with the checkers; waivers with their reasons are in `lint/verilator.vlt` |
| `make elab` | Yosys reads the whole design and fails on any latch other than the clock gate's, a combinational loop, or an undriven or multiply driven net |
| `make test` | every unit test, every top-level test (17 of them again on a second build with two partition-side scan-enable stages and three Q-channel ports), the model self-test, the galois check of the tables, the fault flow's self-test and the self-fault flow's known outcomes; prints `N passed, N failed` |
| `make coverage` | line, branch and cover-property coverage of the shipped RTL over the counts of `make test`; fails below 90% or on an unhit cover property |
| `make formal` | the SymbiYosys proofs; fails on a failed, undecided or timed-out proof |
| `make mutants` | runs each row of `dv/mutants/table.tsv` on a copy of the RTL against its test, or runs its `eqy` equivalence proof |
| `make tables` | regenerates the phase-shifter and compactor tables with their proofs (`make tables-check` compares them with the committed files) |
| `make table-figures` | separation counts and the share of random cubes that encode in manufacturing mode |
| `make top-full` | the full 16 x 256 run at L = 200 (about six minutes, outside CI) |
| `make fault-coverage` | the coverage targets on the reference partition, with the top-up cube generation of interval 15 (outside CI, about 30 minutes) |
| `make self-fault` | the self-fault campaign: each BIST unit as a gate netlist with one stuck-at fault at a time, at the top level (outside CI; `make test` runs a few faults of known outcome) |
| `make synth` | synthesis of the full-size design to ASAP7 and slow-corner timing after floorplan (outside CI, needs `FLOW_HOME`) |
| `make pnr` | layout unit by unit on the OpenROAD flow, joined timing and the pass check (outside CI, needs `FLOW_HOME`) |
| `make netlist-test`, `make netlist-x` | the synthesized netlist in one top-level test, and started from X in Icarus (outside CI) |
| `make format` | Verible formatting of every SystemVerilog file; `make format-check` fails on any file it would change |

Unit testbenches compile at `-O0` through ccache, which also serves the
files that a mutant leaves unchanged. The
[reference partition](doc/refpart.rst) is measured with kyupy 0.0.5. The
latest kyupy, 0.0.6, needs Python 3.12 or later, and `.ci/run` builds its
virtual environment with the `python3` on `PATH`, which is 3.11 here, so it
installs 0.0.5, the newest release for that Python. `make fault-coverage`
also installs numba from PyPI, which kyupy uses to compile its simulation
kernels (without it the same flow runs in plain Python, many times slower).
The flow's self-test in `make test` and `make fault-coverage` install
python-sat 1.8.dev30 from PyPI, whose CaDiCaL solver the top-up cube
generator uses.

Tests take `SEED=N` (default 1). `dv/known_failures.txt` lists tests that are
known to fail, each with its reason; they run and are reported but do not fail
`make test`.

## Measured results

| Figure | Measured | Target | Measured by |
|---|---|---|---|
| Capture overhead per pattern, worst of all 224 legal settings | 16 cycles | at most 16 | `make test` (`top/capture_sweep`, `top/mfg_capture_sweep`) |
| Abort to `rh_req`, worst seen | 6 cycles | at most 256 | `make test` (`top/abort_*`, `top/mfg_abort_*`) |
| BIST fault to `rh_req`, worst seen (uncorrectable OTP word, upset state bits, injected faults, a stuck `tp_en` bit) | 10 cycles | at most 256 | `make test` (`top/otp_double_bit`, `top/inject_*`, `top/tp_stuck_bit`) |
| Abort or BIST fault to `rh_req`, proved for the sequencer, isolation unit and guard together at reduced sizes | at most 130 cycles through the backstop alone | at most 256 | `make formal` (`abort`) |
| Full 16 x 256 run at L = 200 with interval 15 a top-up interval (D = 8), first to last shift including the flush window | 3,318,556 cycles | 3,342,336 for 4,096 patterns | `make top-full` |
| Window waits for override entries, 8 entries and a diagnostic word per pattern, L = 200, OTP latency 20 cycles | 0 cycles | none | `make test` (`unit/store`) |
| Diagnostic re-run of one interval, L = 200, P = 16 | 13,716 cycles | none stated | `make test` (`top/diag_cost`) |
| Waits inside the steady-state windows of a top-up interval (windows 2 to P-1), L = 200, 16 override words and a diagnostic word per pattern, OTP answering every 39, 34, 27 and 19 cycles for C = 1, 2, 4 and 8 | 0 cycles | none (the rates the specification states) | `make test` (`top/topup_rate_c1` to `top/topup_rate_c8`) |
| Tests | 444 passed, 0 failed, no known failure (14 unit tests, 407 top-level tests, 17 top-level tests on the second configuration, the 3 model and fault-flow checks and the 3 self-fault lists) | all pass | `make test` |
| Line and branch coverage of the shipped RTL (Verilator's line and branch points), with 9 exclusions | 99.5% of lines (833 of 837) and 100.0% of branches (834 of 834) | at least 90% each | `make coverage` |
| Cover properties of the test plan | 231 of 231 hit | every one hit | `make coverage` |
| Formal proofs (OCC pulse count and `tp_mode`, isolation order, abort bound and the backstop's quiesced run, ownership, clk and tck handshake, fail FIFO, the top-up stream from read to injection by k-induction at depth 8, test-point enables bounded at 72 steps) | 8 of 8 proved | every one proved | `make formal` |
| Mutants (one-line RTL faults, deliberate test bugs) | 366 rows: 345 killed by tests, 20 proved equivalent, 1 waived (`isol-03`), on the current sources (1,920 s on two cores) | every row killed or proved, at most 2 waived | `make mutants` |
| Phase-shifter chain pairs repeating within 2,000 ring steps, and compactor pairs cancelling within a 200-shift unload | 0 and 0 (8,716 on the earlier table) | none stated | `make table-figures` |
| Closest phase-shifter pair in ring steps, and closest compactor pair in shifts | 84,099,668,584,799 and 105,491,498,941,968 | more than 51,200 and 200 | `make test` (`model/galois_check`) |
| Random cubes encoded in manufacturing mode, L = 200, 20, 40 and 60 care bits | 100%, 100% and 100% (99.98%, 99.71% and 99.37% on the earlier table) | none stated | `make table-figures` |
| Stuck-at coverage, reference partition (7,854 flops, 211 test points), 4,096 patterns with interval 15 a top-up interval (D = 12, C = 8, 24 stream words), of the 161,501 collapsed faults not proved undetectable | 94.87% (94.59% with interval 15 pseudo-random, 86.00% with the test points tied off) | at least 92% | `make fault-coverage` (`FAULT_TOPUP=0` and `FAULT_TP=0 FAULT_TOPUP=0` for the figures without) |
| Launch-on-capture transition coverage, same partition and patterns, of the 221,422 collapsed faults not proved undetectable | 82.43% (82.52% with interval 15 pseudo-random, 47.88% with the test points tied off) | at least 80% | `make fault-coverage` |
| Faults that intervals 0 to 14 leave undetected, settled by the top-up cube generator within its limits (500 conflicts per fault, 1,500 s) | stuck-at: 876 detected by cubes, 39 proved untestable in the top-up test, 8,063 given up, 508 detected only by the top-up patterns; transition: 507, 53, 39,200 and 155 | none stated | `make fault-coverage` |
| Stuck-at faults of the sequencer, PRPG, compactor and MISR netlists that raise a self-check error or a signature mismatch, on the reference run of the verification plan (64 patterns at L = 200), 1,000 faults sampled from each netlist, 4,000 of 44,980 collapsed faults, weighted by collapsed faults | 90.9% (95% interval 90.1% to 91.7%); sequencer 56.8%, PRPG 94.4%, compactor 97.5%, MISR 93.9% | at least 90% (lower bound of the interval) | `make self-fault` (this release's netlists, 73 minutes with five jobs on a shared machine) |
| Detections of that campaign that end in the exit, BIST fault to `rh_req` | at most 11 cycles over 3,047 runs, none later than 256 | at most 256 | `make self-fault` |
| Guard faults that end with the fail or a self-check reported, with a partition fault present, sample of 600 of 21,906 collapsed faults of the current guard netlist, each run watched until the handoff completes or the safe state is decided | 100.0% (95% interval 99.4% to 100.0%), 490 with the fail and 110 with a self-check error; 0 wrong passes, 0 runs that did not end, 0 unknown outcomes; the 16 faults of `dv/selffault/guard.tsv` all end with the fail or a self-check error | none | `make self-fault-guard` (17 minutes with three jobs) |
| Layout, unit by unit, 13 units, all laid out from the current sources | every unit routed with no DRC violation and no unrouted net; worst setup over the units +558.3 ps slow (`uvl_diag`) and +1,057.7 ps fast (`uvl_store`), worst hold +8.5 ps slow (`uvl_decomp`) and +4.3 ps fast (`uvl_occ`); 71,332 cells and 10,116 flops after layout (logic cells without tie, tap and filler cells), 10,098.5 um2 of cells | every unit and the joined timing pass | `make pnr` (`syn/pnr_check.py`) |
| Joined timing of the routed units as `uvl_top` | worst setup +632.4 ps slow and +1,296.2 ps fast, worst hold +9.0 ps slow and +4.9 ps fast | no negative slack | `make pnr` (`make pnr-joined`) |
| Crossings in the layout: every path between `tck` and `clk` within one `clk` period, stale flag against acknowledge, and the `clk_b` toggle and gate paths with 50 ps of skew between `clk` and `clk_b` | slack slow / fast: `tck` to `clk` +937.5 / +1,280.6 ps in `uvl_access` and +1,856.2 / +2,529.4 ps joined, `clk` to `tck` +2,949.3 / +3,044.6 ps; stale flag and acknowledge arrivals 12.8 / 5.8 ps apart against limits of 3,073.0 / 3,098.4 ps; `clk_b` toggle hold +66.1 / +4.3 ps in `uvl_occ` (+66.8 / +4.9 ps joined), gate hold +123.0 / +29.5 ps (+122.5 / +29.0 ps joined) | no negative slack, skew within its limit | `make pnr` (`syn/pnr_check.py`) |
| Whole block after synthesis, floorplan netlist at the slow corner with ideal clocks | 61,682 cells, 10,100 flops, 8,759.3 um2; worst setup +994.9 ps, recovery +191.8 ps | no negative setup slack | `make synth` |
| Synthesized netlist in a top-level test (`bist_short`), and started from X in Icarus (`tp_en` and `tp_mode` among the outputs checked) | `bist_short` passes on the current netlist; start from X passes (799 samples, none unknown) | both pass | `make netlist-test`, `make netlist-x` |
| CI time on 8 cores, clean clone, empty `HOME` | release 1.3: 8 min 52 s; not measured for this release | about 30 minutes | `.ci/run` |
| CI time on 2 cores (`taskset -c 4,5`, `nproc` 2), clean clone, empty `HOME` | 47 min 25 s: format-check 2 s, lint 1 s, elab 13 s, test 898 s (444 passed), formal 344 s (beside test), coverage 11 s, mutants 1,920 s; the other six cores ran layouts, the guard's self-fault campaign and synthesis meanwhile | under 60 minutes, and within CI's 120 | `.ci/run` |

## Known issues

- The block is laid out unit by unit (`make pnr`), because at 55,184 cells
  it is past the 40,000 cells up to which the flow takes it whole. The joined
  timing reads every routed unit with its own clock tree and parasitics, but
  the wires between units are ideal, the clock trees of different units are
  not balanced against each other, and each unit places its own pins (see
  [the implementation](doc/implementation.rst)).
- The netlist top-level test runs the platform's combinational cell models
  with our own models of the four flop and clock-gate cells, because Verilator
  5.052 updates the platform's flop models within the clock edge. The
  start-from-X check in Icarus uses the platform models throughout.
- The self-fault target is met over the four netlists together, but not by
  the sequencer alone (`make self-fault`). Weighted by collapsed faults,
  90.9% (95% interval 90.1% to 91.7%) raise a self-check error or a
  signature mismatch, down from 92.1% in release 1.3. The compactor carries
  half of that weight at 97.5%, while the sequencer reaches 56.8% (53.7% to
  59.8%, 60.6% before), and the four units averaged with equal weight reach
  85.7%. The sequencer's netlist grew from 5,220 to 6,032 collapsed faults
  with the stream slots, which the campaign's reference run, pseudo-random
  only, never uses. Most of the sequencer's
  undetected faults sit in logic that the 64-pattern reference run does not
  use: capture settings, low-toggle shares, counter bits and manufacturing
  paths outside the run, the retry and diagnostic re-run path, watchdog-only
  events and reset pins of flops that are loaded before they are read. The
  guard checks the pulses of each capture train, but not where the train
  sits after the last shift, so a fault that only lengthens a capture window
  passes. The groups of undetected faults were sorted for release 1.2's
  campaign and not again for this one.
- A single guard fault can raise the safe state after a completed exit.
  With a net in the input cone of the backstop's handoff flag stuck at 1
  (site 3635 of the guard's fault list), the run completes its exit and
  handoff, and 139 cycles later `rh_req` and `clamp_en` rise again without
  a Q-channel request, with cause 14 and the error set. `make
  self-fault-guard` counts it as a self-check error and watches only 16
  cycles past that, so how long the partition stays clamped was not
  checked. The safe state holds until `rst_n`.
- A fault that leaves the block in the safe state (clamped and quiesced,
  `rh_req` high, error set, held until `rst_n`) counts as a self-check error
  in the self-fault lists only when every property of the safe state holds
  for 16,384 cycles and `rst_n` then returns every control output to its
  reset value. The sequencer fault that raises the isolation entry with no
  `START` (site 1510 of the list) ends this way. Site numbers and cone labels
  of the self-fault lists move with every netlist change, so rows that name
  them need checking after RTL changes.
- Single points left in the guard: the logic in front of each check flop
  (it hides only its own check), the log's local causes (abort, deny, droop,
  classes missing, rails fault), the cross-checks themselves (a fault there
  stays latent until a second fault, as with a rail B cause flop stuck at
  no cause), and the class logic ahead of the run record, which both forms
  of the record gate but do not check. A stuck logged flag, or a
  `RESULT` bit of the guard's output stuck at 1, makes `RESULT` read BIST
  fault, fail or aborted from power-up with no cause and the error pair
  clear. `START` is then refused until `rst_n`, so the block refuses
  silently, but never reads pass. A `RESULT` bit stuck at 0 can turn fail,
  BIST fault or aborted into none, because a four-bit code that keeps the
  pass codes two bits from the rest cannot keep none two bits from them as
  well. The error pair and `STATUS.ERROR` still show the error then, and
  `START` stays refused while the error is set. The
  check of the edge at which `tp_en` changes takes the exit's first step
  from the sequencer's state and a retry's abandoned window from the
  sequencer's retry start, so a fault there can move only those two
  allowances. The guard's own commit edge loads its copy of the word only
  while the sequencer's state is in its window states, so a sequencer fault
  that leaves them at a commit edge can also skip that load. A commit left
  out between two equal words changes nothing and is not seen.
- The test-point proof (`make formal`, `formal/tp`) is bounded at 72 steps
  (36 `clk` cycles) with one partition scan-enable stage. A full proof of its
  properties other than the two timing ones (a change only with scan enable
  high, none within a train), and the bounded check at two stages, passed
  when run by hand from the same wrapper, but `make formal` does not run
  them.
- The integration rule's limits on where a test point may sit (only on
  combinational nets between scan flops, free of X in test) and the image
  rule that every group is off in at least one interval are the
  integrator's. The block does not check them. The testbench refuses images
  that break the image rule, and the reference partition follows both.
- In the reference partition the domain B load points read a domain A flop
  (`cycle_q[0]`) over an ordinary timed path between the two synchronous
  domains.
- With the stale flag of the `tck` handshake now synchronized like the
  acknowledge, a TAP access that the `clk` side served before `rst_n` may
  answer with its own result or with `ERROR`, as the interface specification
  allows. No simulation models metastable settling. That the two
  synchronized levels resolve consistently rests on the wrapper's structure
  (the answer and flag settle a cycle before the acknowledge rises), which
  the handshake proof and its checker check as a precondition, and on the
  layout, where `make pnr` bounds every path between `tck` and `clk` to one
  `clk` period and checks that the stale flag and acknowledge paths differ by
  less than one `clk` period less the setup, hold and clock latency margins.
- The synthesized block has 61,682 cells and 10,100 flops (`make synth`),
  over the plan's budget of about 5,000 flops. The manufacturing mask and
  override registers, the override stage of the X-mask, the fail FIFO, the
  TAP and the guard's second copy account for most of the growth. The
  top-up stream path of this release added 749 flops, most of them in
  `uvl_store`.
- A held bit on ring bit `8c+4` of the injection is seen by neither the
  guard's fold, which reads ring bit `8c`, nor the ring's parity
  prediction. In the RTL both ring bits of a channel come from one flop of
  the injection register, so only a fault between the decompressor and the
  ring can do this. It ends as a signature mismatch, not a BIST fault.
- The stream word parity is one bit per word. A stuck channel bit that
  flips an even number of a word's slices is not seen in that word, and a
  stream made only of such words ends as a fail, not a BIST fault.
- The guard's copies of `D`, `C` and `STREAM_LEN` are plain flops, not
  complemented like its configuration copy.
- The concurrent assertions do not cover the watchdog's counting of stream
  waits. Unit test `guard` checks it, and cover points record it.
- After a flush in the middle of an attempt (an exit, a stop or a retry
  order) the guard does not compare the fold of the stream words until the
  next record commit. The length checks still run.
- After an abort, a stop or a BIST fault `STREAM_STATUS` shows whichever
  stream the decompressor took its last word from, which the specification
  leaves unspecified.
- Three or more errors can still cancel in the MISR, as in any MISR (about
  2^-64 for random errors).
- The backstop counts a Q-channel timeout only until the first fall of
  `qch_wait` in a run. An upset that drops `qch_wait` for one cycle during the
  answer wait, followed by an isolation unit that also fails to take its own
  timeout exit, would leave a silent port's quiesce without the backstop.
  Either fault alone is still covered.
- The OTP port carries no read tag. An OTP that is not reset with `rst_n` and
  answers a read from before the reset after a new start would have that
  answer taken as the header, so the specification requires the OTP to drop
  a read in flight on `rst_n`.
- The abort-bound proof cuts the guard's fault detectors, compare outputs,
  count flags and second copy into free inputs and holds through the backstop
  alone. The `tck` crossings are declared from the handshake wrapper's
  structure, and no CDC tool has checked them.
- Verilator places the line point of a `return` case item after the
  `return`, so a few such items in the register file count as missed
  although every access runs them.
- The two-core CI time of 47 min 25 s (`.ci/run`) leaves under 13
  minutes to the 60-minute bound. The mutants take two thirds of it, and
  every new row adds a unit build of about half a minute on one core.
- The top-up cube generator of the fault flow settles few of its targets
  within its limits (`make fault-coverage`). Each SAT call takes one to two
  seconds on the shared frames of the good circuit, so of the 8,978 stuck-at
  and 39,760 transition faults that intervals 0 to 14 leave, 7,946 and
  38,534 were never tried before the 1,500 s limit. The top-up interval
  then gains 0.28 points of stuck-at coverage and loses 0.09 points of
  transition coverage against a pseudo-random interval 15, whose tail is a
  different random draw. Both targets stay met. The generator does not
  split a merged pattern that fails to encode, and its proof of
  untestability covers only its own one- and two-frame test.
- The whole-block synthesis is timed with ideal clocks and no hold repair,
  so its fast corner shows -15.8 ps of hold slack on 580 endpoints, 578 of
  them ports (`make synth`). The reset nets are not buffered before
  placement. The routed units have their resets buffered, their hold
  repaired and both timed by the layout.
- A run that starts while a read of an earlier run is unanswered counts that
  wait against its own `WDOG_OTP` from its `START`. If `WDOG_OTP` was lowered
  between the runs, a read answered within the earlier run's limit can still
  end the new run with cause 5. The OTP wait is not timed between runs, so an
  OTP that stops answering after an `ABORT` or a stop is reported only by the
  next run.
- CI runs only shortened runs. The full 16 x 256 run is `make top-full`,
  which is run by hand.
