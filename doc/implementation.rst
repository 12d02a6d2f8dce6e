Implementation
==============

Uvarovite-LBIST is laid out with the stock OpenROAD flow scripts on the ASAP7
PDK (RVT cells). Synthesized whole, the block has 61,682 cells and 10,100
flops (the synthesis step of ``make synth``), which is past the size
that the flow routes in the time we have, so we lay it out unit by unit.
Every unit instantiated in ``uvl_top`` is its own top, taken from the same
sources, one flow configuration (``syn/config.mk``) and one SDC
(``syn/uvl_top.sdc``). The routed units are
then read back together as ``uvl_top`` and timed as one design.

Running the layout
------------------

``make pnr`` needs ``FLOW_HOME`` pointing at the ``flow`` folder of an
OpenROAD flow scripts installation. For each unit it runs the whole flow
(synthesis, floorplan, placement, clock tree, global and detailed routing,
extraction), in a build folder outside the sources (``build/pnr`` unless
``PNR_BUILD`` is given). Two units run at a time with two cores each
(``PNR_JOBS``, ``PNR_CORES``), largest first. A unit whose layout still
matches its sources is not run again, only reported.

.. code-block:: sh

   make pnr                                   # every unit, joined timing, check
   make pnr PNR_UNITS="uvl_xmask uvl_prpg"    # some units only

After each unit, ``syn/pnr_report.tcl`` loads the routed database with its
extracted parasitics and writes the cell and flop counts, the area, the worst
setup and hold slack at each corner and the count of unrouted nets and
unconstrained endpoints. ``syn/pnr_joined.tcl`` then has OpenSTA read every
routed unit netlist with its own parasitics under a ``uvl_top`` that only
wires them together (made from the RTL by ``syn/pnr_glue.tcl``, which refuses
any logic outside the units), applies the same SDC and reports the slack of
the whole block. ``syn/pnr_check.py`` reads these reports and the router's
violation count and fails on any miss.

Both reports also give the clock crossings at each corner: the worst slack
of the bounded paths from ``tck`` to the synchronous clocks and back, the
stale flag and acknowledge paths described below, and the worst setup and
hold slack between the ``clk`` and ``clk_b`` domains, with the enable of the
``clk_b`` clock gate and the ``clk_b`` toggle synchronizer given on their
own. A unit without the clocks reports ``none``. The report finds the flops
by their RTL names, which the flattened unit netlists keep inside the
instance names (``u_tap_handshake.u_stale_sync.sync_stage_q[0]``) and the
joined netlist places under the unit instance (``u_access/...``). When a flop
that must be there is not found, or a crossing path is not on the bound, the
report stops with an error line rather than print a figure.

A unit passes when its layout matches the current sources (see the next
section), every net is routed, the detailed router ends with no DRC
violation, no endpoint is unconstrained, and the worst setup and hold slack
(recovery and removal included) are zero or more at the slow (``WC``, SS
corner libraries) and the fast (``BC``, FF) corner. Two kinds of endpoint
carry no timing by design and are counted apart: the partition clock outputs
and the first stage of each synchronizer on an asynchronous input. The joined
timing passes on the same slack and endpoint rules.

A unit and the joined timing also fail on a negative slack of a bounded
``tck`` crossing or of a path between the ``clk`` and ``clk_b`` domains at
either corner, and on a stale flag and acknowledge skew past its limit.
``uvl_access`` must report the ``tck`` figures, ``uvl_occ`` the ``clk_b``
figures, and the joined timing both.

Keeping layouts between releases
--------------------------------

A routed unit is kept from one release to the next for as long as it matches
its sources, so a release lays out only the units it changed. We decide this
on the synthesized netlist rather than on the source files. Every unit is
synthesized from the whole file list and reads the package ``uvl_pkg``, and a
release often adds a constant or a struct there that most units never use. A
hash of the files would then call every layout stale, although most units
map to exactly the same cells as before.

Each layout therefore keeps a fingerprint of what it was made from, in three
parts:

.. list-table:: Layout fingerprint
   :header-rows: 1

   * - Part
     - Taken from
     - Left out of the hash
   * - netlist
     - ``1_2_yosys.v``, the output of the flow's synthesis, which the
       floorplan step reads
     - Yosys attributes and comments, because the attributes carry the
       source file and line of every object and move with any edit above it
   * - SDC
     - ``1_2_yosys.sdc``, the copy of ``syn/uvl_top.sdc`` that the flow
       takes at synthesis and every later step reads
     - comment and blank lines
   * - configuration
     - a copy of ``syn/config.mk`` taken when the layout starts
     - comment and blank lines

The fingerprint of the current sources comes from the flow's own two Yosys
steps, run on each unit from scratch in a separate build folder
(``build/pnr-fresh``, ``PNR_FRESH``). A layout is current when its kept
fingerprint equals that one in all three parts. Any other state fails
``make pnr-check``, and ``make pnr`` acts on it as follows. The check makes
these syntheses again every time it runs, which took 4 minutes for the 13
units with ``make -j2 pnr-check``. It never writes into the layout build
folder.

.. list-table:: Layout states
   :header-rows: 1

   * - State
     - Meaning
     - ``make pnr``
   * - current
     - routed, fingerprint equal to the sources'
     - keeps it and does not call the flow, and runs the report again only
       when it is older than the layout or the report scripts
   * - resume
     - not finished, started from the current sources
     - calls the flow, which continues from its last finished step
   * - stale
     - fingerprint differs, or not finished and started from other sources
     - removes the unit's results, logs and reports, and lays it out again
   * - missing
     - no layout
     - lays it out
   * - unknown
     - routed, but no fingerprint kept
     - refuses, until the layout is removed or adopted (below)

The flow is never called on a current layout, because its makefile compares
file dates and would start again from synthesis after any package edit. The
same holds for a resumed layout: a checkout that touches any source file
while a layout is unfinished makes the flow start that unit again from
synthesis, so a layout build should run on a copy of the sources that is
left alone until it ends.
After the flow, the fingerprint is taken from the layout's own synthesis
output and compared with that of the current sources. If they differ, or if
``syn/config.mk`` was changed while the flow ran, the layout matches neither
the old sources nor the new ones, so it is removed and the unit fails. The joined timing keeps the fingerprints of
the units it read (``joined/units.txt``), and the check fails when a unit has
been laid out again since.

The versions of Yosys, OpenROAD and the platform files are not part of the
fingerprint, so after an update of the flow installation the layout build
folder must be removed. The core count (``PNR_CORES``) is left out as well,
because it sets how many threads the tools use and not what they are given.

A layout routed before fingerprints were kept is unknown. It can be adopted
with ``make pnr-adopt PNR_ADOPT_CONFIG=FILE``, where ``FILE`` is the
configuration that it ran with. The target gives a unit a fingerprint only
when its kept netlist and SDC and the named configuration all match the
current sources.

We checked the criterion by synthesizing units from edited copies of the
tree with the flow's two Yosys steps, as ``make pnr-fingerprints`` runs them.

.. list-table:: Fingerprints after source edits
   :header-rows: 1

   * - Edit
     - Units synthesized
     - Fingerprint changed
   * - none, the same sources synthesized again in other build folders,
       with one and with two or three cores
     - ``uvl_access``, ``uvl_compact``, ``uvl_decomp``, ``uvl_guard``,
       ``uvl_misr``, ``uvl_reset_sync``, ``uvl_store``, ``uvl_xmask``
     - none
   * - a constant, a packed struct and a function added to ``uvl_pkg``
     - all 13
     - none
   * - two comment lines added near the top of ``uvl_misr.sv``
     - ``uvl_misr``
     - none
   * - one operand of the signature XOR inverted in ``uvl_misr.sv``
     - ``uvl_misr``
     - ``uvl_misr``
   * - the reset value ``WDOG_OTP_RESET`` in ``uvl_pkg`` changed, which only
       the register file reads
     - ``uvl_access``, ``uvl_guard``
     - ``uvl_access``
   * - this release's last package change (cause 20 added), made after
       four layouts had passed synthesis
     - ``uvl_access``, ``uvl_compact``, ``uvl_store``, ``uvl_xmask``
     - none
   * - the injection of ``uvl_decomp`` inverted, and a comment of
       ``syn/config.mk`` changed
     - ``uvl_decomp``, ``uvl_reset_sync``
     - ``uvl_decomp``, which ``make pnr`` laid out again while it kept
       ``uvl_reset_sync``

Files kept with a layout
~~~~~~~~~~~~~~~~~~~~~~~~

Once a unit's flow has finished, ``make pnr`` deletes the intermediate
databases of every step and the GDS, and keeps only what the report, the
joined timing and the fingerprint read. The logs and reports of the flow are
kept as well, because the check reads the router's violation count and the
step times from them.

.. list-table:: Files kept per unit in ``results/asap7/uvl/UNIT``
   :header-rows: 1

   * - File
     - Read by
   * - ``6_final.v``, ``6_final.spef``
     - the joined timing
   * - ``6_final.odb``, ``6_final.sdc``
     - the unit report, with ``6_final.spef``
   * - ``1_2_yosys.v``, ``1_2_yosys.sdc``, ``config.mk``,
       ``fingerprint.txt``
     - the freshness check
   * - ``unconstrained.txt``
     - written by the unit report

The flow's logs (about 0.3 MB a unit) and its reports, mostly images of the
placement and routing (about 6 MB a unit), stay in ``logs`` and ``reports``.
For the current layouts of all 13 units, ``make pnr`` keeps 254 MB of
results, 83 MB of reports and 4 MB of logs under ``build/pnr``, measured
with ``du``. The largest results are those of ``uvl_xmask`` (62 MB),
``uvl_store`` (49 MB) and ``uvl_access`` (46 MB), and the smallest units
keep 1 to 2 MB.

Units and what stays untimed
----------------------------

The units are ``uvl_access`` (with the TAP), ``uvl_xmask``, ``uvl_store``,
``uvl_compact``, ``uvl_guard``, ``uvl_diag``, ``uvl_prpg``, ``uvl_seq``,
``uvl_isol``, ``uvl_occ``, ``uvl_misr``, ``uvl_decomp`` and the controller's
reset synchronizer (``uvl_reset_sync``). None is above 40,000 cells.

A unit alone cannot see the other end of a port to a sibling unit, so the SDC
gives each such port half of the ``clk`` period on the outside, and leaves
hold on paths from a sibling and paths straight through a unit (input to
output with no flop) to the joined timing. The joined timing sees every path
between units whole, with each unit's own clock tree and parasitics. What it does not
see:

* the wires between units, which are ideal because the units are not placed
  together;
* the balance between the clock trees of different units, which a placement
  of the whole block would build, so the skew between units is what the unit
  layouts left;
* the placement of the block's ports, since each unit places its own pins.

Constraints
-----------

``syn/uvl_top.sdc`` is written for ``uvl_top`` and applies unchanged to
every unit. A unit carries the block ports it drives under their block names
(``uvl_isol`` has ``q_reqn`` and ``scan_en``, for example), so each
interface delay finds its ports wherever they are, and a clock or delay whose
ports are absent is skipped.

.. list-table:: Clocks
   :header-rows: 1

   * - Clock
     - Period
     - Relation
   * - ``clk``
     - 3,125 ps (320 MHz)
     - reference
   * - ``clk_b``
     - 6,250 ps (160 MHz)
     - synchronous to ``clk``, rising edges aligned within 50 ps, timed
       with it
   * - ``part_clk_a``, ``part_clk_b``
     - as ``clk``, ``clk_b``
     - generated clocks at the OCC's clock-gate outputs
   * - ``tck``
     - 25,000 ps (40 MHz)
     - asynchronous, every crossing bounded to one ``clk`` period

Every port but the clocks has a maximum and a minimum delay. An input
minimum of 50 ps is the clock-to-output time of a driving flop at the fast
corner, and an output minimum of -50 ps is the hold time of a receiving flop
with its clock skew.

.. list-table:: Port delays (ps, relative to the clock named)
   :header-rows: 1

   * - Ports
     - Clock
     - Max
     - Min
     - Reason
   * - APB inputs
     - ``clk``
     - 1,250
     - 50
     - bridge flops plus interconnect, 40 % of the cycle outside
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - ``clk``
     - 1,250
     - -50
     - sampled by the bridge, 40 % outside
   * - OTP read inputs
     - ``clk``
     - 1,250
     - 50
     - OTP read port registered on ``clk``
   * - ``otp_req``, ``otp_addr``
     - ``clk``
     - 1,250
     - -50
     - as above
   * - ``q_acceptn``, ``q_deny``, ``q_active``, ``rh_ack``, ``droop_warn``
     - ``clk``
     - 1,250
     - 50
     - enter two-flop synchronizers, also declared false paths
   * - ``q_reqn``, ``clamp_en``, ``rh_req``, ``safe_err_p``, ``safe_err_n``
     - ``clk``
     - 1,250
     - -50
     - sampled by the power controller and safety manager on ``clk``
   * - ``tester_si``
     - ``clk``
     - 1,560
     - 50
     - crosses the pads from the tester, half the cycle outside
   * - ``tester_so``
     - ``clk``
     - 1,560
     - -50
     - as above
   * - ``chain_so``
     - ``clk``
     - 1,560
     - 50
     - chain ends spread over the partition, half the cycle on the wires
   * - ``chain_si``
     - ``clk``
     - 1,560
     - -50
     - as above
   * - ``scan_en``
     - ``clk``
     - 1,250
     - -50
     - first flop of the partition's scan-enable pipeline
   * - ``tp_en``, ``tp_mode``
     - ``clk``
     - 1,560
     - -50
     - test-point gates spread over the partition, like the chain ends
   * - ``tap_tms``, ``tap_tdi``, ``trst_n``
     - ``tck``
     - 6,000
     - 500
     - driven by the tester after a rising edge, sampled at the next one,
       6 ns for pads and board
   * - ``tap_tdo``, ``tap_tdo_en``
     - ``tck``
     - 6,000
     - -500
     - leave falling-edge flops, sampled by the tester on the next rising
       edge
   * - ``rst_n`` (whole block), ``rst_b_n``
     - ``clk``, ``clk_b``
     - 1,250
     - 50
     - raw resets into reset synchronizers, also declared false paths
   * - ports between units
     - ``clk``
     - 1,562
     - 0
     - half the cycle on each side of the port

.. list-table:: Timing exceptions
   :header-rows: 1

   * - Exception
     - Reason
   * - at most 3,125 ps (one ``clk`` period) of data path, clock latency
       left out, on every path in either direction between ``tck`` and
       ``clk``, ``clk_b`` and the partition clocks, with no hold check
       between them
     - The only crossings are in the TAP handshake wrapper. The request and
       acknowledge levels and the stale flag enter two-flop synchronizers,
       and each data word is held from before its level changes until the
       other side has seen it. The request word reaches ``clk`` registers
       through the register decode two ``clk`` edges after its level first
       meets a synchronizer, and the answer word is taken with the
       synchronized acknowledge, so one period is enough for both. The bound
       counts from the launching clock pin (``set_max_delay
       -ignore_clock_latency``), so it does not depend on how the ``tck`` and
       ``clk`` trees are balanced. The order of the stale flag and the
       acknowledge needs more than the bound and is checked by ``make pnr``
       (see below).
   * - 50 ps of clock uncertainty, setup and hold, between ``clk`` or
       ``part_clk_a`` and ``clk_b`` or ``part_clk_b``
     - The integrator keeps the ``clk_b`` edges within 50 ps of the ``clk``
       edges they coincide with, at the block's pins. Two paths depend on
       it: the ``clk_b`` toggle into the first flop of its ``clk``
       synchronizer in ``uvl_occ``, a hold check on the same edge, and the
       ``clk`` flop that enables the ``clk_b`` clock gate, checked against
       the gate cell's own setup and hold.
   * - two-cycle setup (hold on the launch edge) through ``chain_si`` and
       ``chain_so``
     - Shift edges are four ``clk`` edges apart. ``chain_si`` settles two
       edges before the shift that loads it, and ``chain_so`` is sampled
       three edges after the shift that moves it.
   * - three-cycle setup (hold on the launch edge) through ``tp_en``
     - A new word is shown one edge before the first shift edge of a
       window, with scan enable high. The first capture pulse comes at least
       ``K+1`` edges after the window's last shift edge (interface
       specification, Capture window), so a pulse that can use the word
       comes four edges after the change at the earliest (``L = 1``, one
       partition scan-enable stage, domain A first), and the three-cycle
       path is conservative. A shift edge does not sample it, because every
       test point acts on the functional data path.
   * - false path from ``q_acceptn``, ``q_deny``, ``q_active``, ``rh_ack``,
       ``droop_warn``
     - They only enter two-flop synchronizers.
   * - false path from ``rst_b_n``, ``trst_n`` and the block's ``rst_n``
     - Each is asserted asynchronously. ``rst_b_n`` and ``rst_n`` are
       released through their own reset synchronizers, and ``trst_n`` through
       one that holds only the TAP controller. The other ``tck`` flops see
       the raw release, which is safe because the controller stays in
       Test-Logic-Reset for the first two rising edges after it, so they keep
       their reset values. A unit's ``rst_n`` comes from the controller's
       reset synchronizer and is timed as a port between units.
   * - no hold check from a port from a sibling unit, in a unit alone
     - Hold on such a path depends on the launching and the capturing
       unit's clock trees together. Against an ideal launch clock the
       capturing tree's whole latency shows as a violation at every input
       flop, which swamped the flow's hold repair in ``uvl_xmask``. The
       joined timing checks these paths with both trees.
   * - false path from any input to a port towards a sibling unit, and from
       a port from a sibling to any output, in a unit alone
     - Such a path has no flop in the unit, so the two budgets leave it
       nothing. The joined timing times it whole.

The stale flag and the acknowledge
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The handshake wrapper relies on an order that a bound on each path alone
cannot give. The stale flag clears one ``clk`` period before the acknowledge
rises, and the ``tck`` side uses the outputs of their two synchronizers at
the same edge, so the flag must reach its first stage before any ``tck``
edge that can take the new acknowledge. Each path may take up to 3,125 ps
under the SDC, so on its own the bound would allow a stale path that is
later than the acknowledge path by almost a whole period.

The report therefore gives, at each corner, the arrival of each of the two
paths at its first stage as the bound measures it, from the launching clock
pin. It also gives what the bound leaves out: the launch latency less the
capture latency of each path (launch as a late arrival, capture as an early
one, as a setup check takes them), the setup time of the stale flag's first
stage and the hold time of the acknowledge's first stage. The pass check
fails when the two arrivals differ by at least the ``clk`` period less a
margin, which is the sum of

* the setup time, which the stale flag needs before the edge,
* the hold time (zero when negative), since an acknowledge that arrives up
  to that long after the edge can still be taken, and
* the difference of the two latency terms, whatever its sign.

With a setup time of 35 ps, a hold time of 15 ps and latency terms that
differ by 20 ps, for example, the two arrivals may differ by less than
3,055 ps. Only a stale path later than the acknowledge breaks the order, but
the check bounds the difference either way, as the SDC bounds both
directions alike.

In the current layout of ``uvl_access`` (``make pnr``) the stale path arrives
12.8 ps later than the acknowledge path at the slow corner and 5.8 ps later
at the fast one, against limits of 3,073.0 ps and 3,098.4 ps.

Which paths cross, and why one period is enough, comes from the structure
of the handshake wrapper. No CDC tool has checked the crossings.

Synthesis and timing of the whole block
---------------------------------------

``make synth`` runs the flow's synthesis and floorplan on ``uvl_top`` whole
and then times the floorplan netlist at the slow corner with
``syn/sta.tcl``. The clocks are ideal and the cells are not yet placed, so
the slack is logic delay against the clocks of the SDC with no wire delay.
The reset net is not buffered before placement, so recovery checks are
reported once and then set aside for the data-path figures. The target fails
on negative setup slack.

.. code-block:: sh

   make synth SYNTH_CORES=2

Besides the worst slack, the script lists the ten worst endpoints with their
logic depth and clocks, and the worst register-to-register path of every
pair of units. The second list is the one to hold against the joined timing
of the routed units, since each unit layout sees its sibling units only
through a half-cycle budget.

The figures below come from the current RTL and SDC. The synthesized
netlist is the one that ``make netlist-test`` and ``make netlist-x`` run.

.. list-table:: Whole-block synthesis (``make synth``)
   :header-rows: 1

   * - Figure
     - Measured
   * - Cells after synthesis (Yosys statistics)
     - 61,682
   * - Flops after synthesis
     - 10,100 (5,264 with an asynchronous reset to 0 or 1, and 4,836
       without one, of which 4,793 are ``DFFHQ`` and 43 ``DFFLQ``), and
       2 clock gates
   * - Cell area after synthesis
     - 8,759.3 um2
   * - Instances at the floorplan
     - 61,666 after 16 unused instances are removed, then 5,365 tie cells
   * - Worst setup slack, data paths, slow corner
     - +994.9 ps (total negative slack 0)
   * - Worst setup slack with recovery checks, slow corner
     - +191.8 ps
   * - Worst hold slack, slow and fast corner
     - +24.2 ps and -15.8 ps

The floorplan ties every constant input to its own tie cell, and it removes
16 instances whose outputs have no load. Three of them are flops, so the
timed netlist has 10,097 flops.

The recovery figure says little about the layout. Before placement the
reset net reaches over 5,000 flops without a buffer, and the floorplan's
timing repair resizes 14 instances. Placement buffers the net.

Every path meets 320 MHz on ``clk``, 160 MHz on ``clk_b`` and 40 MHz on
``tck``. The worst endpoint is on ``clk``. Its path starts at
``apb_pprot[0]`` and ends in the manufacturing mask registers of
``uvl_access`` (``access_xmask_mfg``) after 19 logic levels.
A path from a block input through one unit into another has no flop in the
first unit, so the unit layouts leave it to the joined timing.
The worst of these, an APB access to the pop register of the fail FIFO that
is decoded in ``uvl_access`` and decides in the same cycle whether
``uvl_diag`` drops an entry, is the worst path of the joined timing.

.. list-table:: Least slack between units, register to register (``make synth``)
   :header-rows: 1

   * - From
     - To
     - Slack (ps)
     - Endpoint
   * - ``uvl_guard``
     - ``uvl_access``
     - 1,952.8
     - ``access_xmask_mfg``
   * - ``uvl_access``
     - ``uvl_seq``
     - 2,145.3
     - ``tp_en``
   * - ``uvl_store``
     - ``uvl_seq``
     - 2,188.0
     - ``tp_en``
   * - ``uvl_access``
     - ``uvl_store``
     - 2,189.7
     - ``u_topup.first_product_q``
   * - ``uvl_store``
     - ``uvl_decomp``
     - 2,190.7
     - ``decomp_seq_ready``
   * - ``uvl_access``
     - ``uvl_diag``
     - 2,197.8
     - ``u_fifo.fifo_entry_q``
   * - ``uvl_access``
     - ``uvl_decomp``
     - 2,207.6
     - ``decomp_seq_ready``
   * - ``uvl_seq``
     - ``uvl_decomp``
     - 2,213.8
     - ``decomp_seq_ready``

The other 39 pairs of units that have a path between them have 2,220.7 ps
of slack or more. The decompressor's ready flag (``decomp_seq_ready``),
which the sequencer reads before it decides a slot that needs stream bits,
is reached from ``uvl_seq``, ``uvl_store`` and ``uvl_access``. The worst
paths into the sequencer end in its test-point output register
(``tp_en``).

The negative hold slack at the fast corner is found on 580 endpoints, and
578 of them are block outputs. The script counts these endpoints and does
not name them. An output leaves a flop with little logic after it, while
the -50 ps output minimum asks for 50 ps. With ideal clocks the launch flop
sees no clock latency, so we take this figure as a reference only. The
clock tree adds its latency to each of these paths, and the hold repair of
the layout buffers what is left, so every unit has positive hold slack
after layout (below).

Layout results
--------------

The table gives the figures of ``syn/pnr_report.tcl`` on each routed and
extracted database, as ``make pnr`` printed them for the current sources.
All 13 units were laid out from these sources. Each layout's fingerprint
matches their synthesis, so ``make pnr`` passes with every unit current and
the joined timing run on them.

.. list-table:: Routed units (``make pnr``, ``syn/pnr_check.py``)
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Setup WS slow / fast (ps)
     - Hold WS slow / fast (ps)
     - Router DRC
     - Unrouted nets
     - Flow time (min)
   * - ``uvl_access``
     - 11,156
     - 1,630
     - 1,564.9
     - 631.8 / 1,120.7
     - 32.5 / 19.4
     - 0
     - 0
     - 55
   * - ``uvl_xmask``
     - 16,472
     - 1,569
     - 2,041.8
     - 619.0 / 1,138.8
     - 93.9 / 41.4
     - 0
     - 0
     - 64
   * - ``uvl_store``
     - 14,378
     - 2,635
     - 2,130.9
     - 594.3 / 1,057.7
     - 55.8 / 34.9
     - 0
     - 0
     - 50
   * - ``uvl_compact``
     - 8,081
     - 762
     - 1,108.2
     - 993.3 / 1,289.6
     - 21.1 / 21.8
     - 0
     - 0
     - 27
   * - ``uvl_guard``
     - 6,468
     - 1,238
     - 1,061.4
     - 744.3 / 1,185.2
     - 68.6 / 29.1
     - 0
     - 0
     - 10
   * - ``uvl_diag``
     - 5,384
     - 990
     - 792.5
     - 558.3 / 1,077.2
     - 81.4 / 36.9
     - 0
     - 0
     - 19
   * - ``uvl_prpg``
     - 3,958
     - 577
     - 609.9
     - 923.3 / 1,265.2
     - 128.3 / 63.0
     - 0
     - 0
     - 14
   * - ``uvl_seq``
     - 1,976
     - 275
     - 282.9
     - 617.9 / 1,161.9
     - 68.1 / 31.1
     - 0
     - 0
     - 7
   * - ``uvl_isol``
     - 1,078
     - 138
     - 155.5
     - 945.7 / 1,285.2
     - 67.4 / 30.7
     - 0
     - 0
     - 4
   * - ``uvl_occ``
     - 453
     - 62
     - 65.3
     - 997.7 / 1,303.1
     - 63.2 / 4.3
     - 0
     - 0
     - 3
   * - ``uvl_misr``
     - 1,038
     - 151
     - 161.1
     - 1,113.8 / 1,377.8
     - 92.1 / 41.8
     - 0
     - 0
     - 4
   * - ``uvl_decomp``
     - 881
     - 87
     - 119.6
     - 919.4 / 1,271.7
     - 8.5 / 26.5
     - 0
     - 0
     - 4
   * - ``uvl_reset_sync``
     - 9
     - 2
     - 4.5
     - 1,363.5 / 1,469.0
     - 74.5 / 34.3
     - 0
     - 0
     - 1

Cells are the logic cells after layout, without tie, tap and filler cells.
Area is the cell area. The flow time adds up the elapsed time of the flow's
steps, on a machine that ran other builds beside them. Together the rows
have 71,332 cells, 10,116 flops and 10,098.5 um2 of cells, and 262 minutes
of flow time. ``uvl_decomp`` has the least hold
slack at the slow corner, on its channel register, and ``uvl_occ`` at the
fast corner, on the first stage of the synchronizer that samples the
``clk_b`` toggle.

One unit needs its own floorplan settings. ``uvl_reset_sync`` has two
flops, and a floorplan sized by utilization has no room for a row with its
tap cells, so it takes a fixed 16.2 um square die.

The joined timing reads the 13 routed units as ``uvl_top``.

.. list-table:: Joined timing of the routed units (``make pnr-joined``)
   :header-rows: 1

   * - Figure
     - Slow corner
     - Fast corner
   * - Worst setup slack
     - +632.4 ps
     - +1,296.2 ps
   * - Worst hold slack
     - +9.0 ps
     - +4.9 ps

The worst setup path at the slow corner starts at ``apb_pprot[0]`` and runs
through the register decode of ``uvl_access`` into an entry of the fail
FIFO in ``uvl_diag``. At the fast corner the worst setup endpoint is in
``access_xmask_mfg``. The worst hold endpoint is the channel register of ``uvl_decomp``
(``decomp_channel_q``) at the slow corner and the first stage of the
``clk_b`` toggle synchronizer in ``uvl_occ`` at the fast one. No endpoint is
unconstrained. The two partition clock outputs and the first stages of the
six synchronizers on asynchronous inputs are counted apart, as intended.

The crossings are reported by the units that hold them and again by the
joined timing. Every slack below is positive, so the crossings pass at both
corners.

.. list-table:: Clock crossings, worst slack (ps)
   :header-rows: 1

   * - Report
     - Paths
     - Slow
     - Fast
   * - ``uvl_access`` (``make pnr``)
     - ``tck`` to ``clk``, bounded
     - 937.5
     - 1,280.6
   * - ``uvl_access`` (``make pnr``)
     - ``clk`` to ``tck``, bounded
     - 2,949.3
     - 3,044.6
   * - ``uvl_occ`` (``make pnr``)
     - ``clk_b`` toggle into its ``clk`` synchronizer, hold
     - 66.1
     - 4.3
   * - ``uvl_occ`` (``make pnr``)
     - enable of the ``clk_b`` clock gate, hold
     - 123.0
     - 29.5
   * - joined (``make pnr-joined``)
     - ``tck`` to ``clk``, bounded
     - 1,856.2
     - 2,529.4
   * - joined (``make pnr-joined``)
     - ``clk_b`` toggle into its ``clk`` synchronizer, hold
     - 66.8
     - 4.9
   * - joined (``make pnr-joined``)
     - enable of the ``clk_b`` clock gate, hold
     - 122.5
     - 29.0

Netlist checks
--------------

Both checks run on ``uvl_top`` synthesized whole by the flow (Yosys with the
slang frontend, mapped to ASAP7 RVT cells), the netlist that ``make synth``
times.

``make netlist-test`` builds the top-level harness of ``dv/top`` unchanged
against the netlist instead of the RTL and runs ``bist_short`` with its seed
from the test list. The test is a short BIST run whose signature, result
registers and partition-side events are predicted by the reference model.
The netlist is simulated with the platform's combinational cell models and
``empty.v``. Its four sequential cell types (``DFFASRHQNx1``, ``DFFHQx4``,
``DFFLQx4`` and the clock gate ``ICGx1``) are simulated with our own models
in ``dv/netlist/asap7_seq_models.sv``, written from the Liberty functions
with nonblocking updates. Verilator 5.052 builds the platform's sequential
models, whose flops are UDP tables, but their outputs change within the same
evaluation as the clock edge, so data passes through a chain of flops on one
edge. Two flops in series showed it (the second followed the input in the
same cycle), and ``bist_short`` on the platform models failed with
``CLKB_PHASE`` and ``ONEHOT`` raised in ``CAUSE`` early in the run. The
platform's own ``dff.v`` takes the same approach for its three plain flops,
which this netlist does not use.

``make netlist-x`` simulates the same netlist in Icarus Verilog with every
platform model (``*RVT*.v`` and ``empty.v``), where the UDP flops behave.
Every flop and latch starts at X and the three resets are X for the first
half cycle, then held low for eight ``clk`` cycles with the other inputs
idle. From the release on, ``clamp_en``, ``q_reqn``, ``scan_en``, ``rh_req``,
``safe_err_p``, ``safe_err_n``, ``part_clk_a``, ``part_clk_b``,
``tap_tdo_en`` and ``apb_pready`` are sampled a quarter period after every
``clk`` edge for 400 cycles and must be 0 or 1, and so must ``tp_en`` and
``tp_mode``.

The passing results below are from the netlist of the current sources,
the same synthesis as ``make synth`` (its statistics are identical). The
failing run with the platform's sequential models was on an earlier netlist
of 51,901 cells and 8,884 flops.

.. list-table:: Netlist check results
   :header-rows: 1

   * - Check
     - Netlist
     - Result
     - Make target
   * - ``bist_short`` (seed 2) on the netlist
     - 61,682 cells, 10,100 flops, 8,759.3 um2
     - pass
     - ``make netlist-test``
   * - control outputs known after reset from X
     - same netlist
     - pass, 799 samples, none unknown (``tp_en`` and ``tp_mode`` among the outputs)
     - ``make netlist-x``
   * - ``bist_short`` with the platform's sequential models
     - 51,901 cells, 8,884 flops
     - fails with 12 errors, as described above
     - ``make netlist-test`` before the model change
