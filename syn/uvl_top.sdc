# Timing constraints for uvl_top and for each of its units as a top
# A unit carries the top-level ports it drives under their top-level names,
# so the interface delays below apply to it unchanged. Its other ports connect
# to sibling units and get the half-cycle budget at the end of this file.

set clk_period 3125
set clk_b_period [expr {2 * $clk_period}]
set tck_period 25000

proc uvl_ports {patterns} {
  return [get_ports -quiet $patterns]
}

proc uvl_has {patterns} {
  return [expr {[llength [uvl_ports $patterns]] > 0}]
}

# Clocks
# clk_b is divided from clk outside the block, so its rising edges line up
# with every other clk rising edge and the two are timed as one synchronous
# pair.
set sync_clocks {}
if {[uvl_has clk]} {
  create_clock -name clk -period $clk_period [get_ports clk]
  lappend sync_clocks clk
}
if {[uvl_has clk_b]} {
  create_clock -name clk_b -period $clk_b_period -waveform [list 0 $clk_period] \
    [get_ports clk_b]
  lappend sync_clocks clk_b
}
if {[uvl_has tck]} {
  create_clock -name tck -period $tck_period [get_ports tck]
}

# Partition clocks
# The OCC gates clk and clk_b for the partition. Naming the gate outputs lets
# the partition's own constraints refer to them.
if {[uvl_has part_clk_a]} {
  create_generated_clock -name part_clk_a -source [get_ports clk] -divide_by 1 \
    [get_ports part_clk_a]
  lappend sync_clocks part_clk_a
}
if {[uvl_has part_clk_b]} {
  create_generated_clock -name part_clk_b -source [get_ports clk_b] -divide_by 1 \
    [get_ports part_clk_b]
  lappend sync_clocks part_clk_b
}

# clk and clk_b alignment
# The integrator keeps the clk_b edges within 50 ps of the clk edges they
# coincide with, at the block's pins. That skew is uncertainty between every
# clock of one domain and every clock of the other, so the same-edge hold
# into the clk_b toggle synchronizer and the clock-gate check of the clk_b
# gate are closed with it.
set clk_b_skew 50
foreach clock_a {clk part_clk_a} {
  foreach clock_b {clk_b part_clk_b} {
    if {[llength [get_clocks -quiet $clock_a]] > 0 && [llength [get_clocks -quiet $clock_b]] > 0} {
      set_clock_uncertainty -from [get_clocks $clock_a] -to [get_clocks $clock_b] $clk_b_skew
      set_clock_uncertainty -from [get_clocks $clock_b] -to [get_clocks $clock_a] $clk_b_skew
    }
  }
}

# tck and clk crossings
# The only paths between tck and clk are inside the TAP handshake wrapper.
# The request and acknowledge levels and the stale flag enter two-flop
# synchronizers, and each data word is held from before its level changes
# until the other side has seen it. The request word reaches clk registers
# through the register decode two clk edges after its level first meets a
# synchronizer, the answer word is taken with the synchronized acknowledge,
# and the stale flag must settle less than one clk period after the
# acknowledge that follows it by one clk period. Every path in either
# direction is therefore held to one clk period of wire and logic, clock
# latency left out, and the pass check bounds the difference between the
# stale flag and acknowledge paths. Hold has no meaning between the two.
if {[uvl_has tck] && [llength $sync_clocks] > 0} {
  set crossing_bound $clk_period
  set_max_delay -ignore_clock_latency $crossing_bound -from [get_clocks tck] \
    -to [get_clocks $sync_clocks]
  set_max_delay -ignore_clock_latency $crossing_bound -from [get_clocks $sync_clocks] \
    -to [get_clocks tck]
  set_false_path -hold -from [get_clocks tck] -to [get_clocks $sync_clocks]
  set_false_path -hold -from [get_clocks $sync_clocks] -to [get_clocks tck]
}

set named_ports {clk clk_b tck part_clk_a part_clk_b}

# Only ports of the given direction take the delay. A unit can have an input
# named like a block output (uvl_guard reads tp_en and tp_mode), and that
# input keeps the delay of a port between units.
proc uvl_io_delay {direction clock max min patterns} {
  global named_ports
  set wanted [expr {$direction eq "in" ? "input" : "output"}]
  set ports {}
  foreach port [uvl_ports $patterns] {
    if {[get_property $port direction] eq $wanted} {
      lappend ports $port
    }
  }
  if {[llength $ports] == 0} {
    return
  }
  foreach port $ports {
    lappend named_ports [get_full_name $port]
  }
  if {$direction eq "in"} {
    set_input_delay -clock $clock -max $max $ports
    set_input_delay -clock $clock -min $min $ports
  } else {
    set_output_delay -clock $clock -max $max $ports
    set_output_delay -clock $clock -min $min $ports
  }
}

# Minimum delays
# An input minimum is the clk-to-q of the driving flop at the fast corner. An
# output minimum of -50 ps is the hold time of the receiving flop with its
# clock skew.
set in_min 50
set out_min -50

# APB
# The bridge drives from flops on clk and samples on clk, with the
# interconnect between, so 40 % of the cycle goes to the outside.
set apb_delay 1250
uvl_io_delay in clk $apb_delay $in_min \
  {apb_paddr* apb_psel apb_penable apb_pwrite apb_pwdata* apb_pstrb* apb_pprot*}
uvl_io_delay out clk $apb_delay $out_min {apb_prdata* apb_pready apb_pslverr}

# OTP
# The OTP read port is registered on clk at both ends.
set otp_delay 1250
uvl_io_delay in clk $otp_delay $in_min {otp_rvalid otp_rdata* otp_rcheck* otp_rerror}
uvl_io_delay out clk $otp_delay $out_min {otp_req otp_addr*}

# Q-channel, clamp, reset handoff and droop
# The inputs only enter two-flop synchronizers (false paths below), and the
# outputs go to the power controller, which samples them on clk.
set power_delay 1250
uvl_io_delay in clk $power_delay $in_min {q_acceptn* q_deny* q_active* rh_ack droop_warn}
uvl_io_delay out clk $power_delay $out_min {q_reqn* clamp_en rh_req}

# Safety manager
uvl_io_delay out clk $power_delay $out_min {safe_err_p safe_err_n}

# Tester channels
# The channels cross the pads to the tester, so half the cycle goes outside.
set tester_delay 1560
uvl_io_delay in clk $tester_delay $in_min {tester_si*}
uvl_io_delay out clk $tester_delay $out_min {tester_so*}

# Scan chains and scan enable
# The chain ends are spread over the partition, so half the cycle goes to the
# wires. scan_en enters the partition's own pipeline on the free-running clk.
set chain_delay 1560
uvl_io_delay in clk $chain_delay $in_min {chain_so*}
uvl_io_delay out clk $chain_delay $out_min {chain_si*}
uvl_io_delay out clk 1250 $out_min {scan_en}

# Scan chain multicycle
# Shift edges are four clk edges apart. chain_si settles two edges before the
# shift that loads it, and chain_so is sampled three edges after the shift
# that moves it, so both have at least two clk cycles.
set chain_ports [uvl_ports {chain_si* chain_so*}]
if {[llength $chain_ports] > 0} {
  set_multicycle_path -setup 2 -through $chain_ports
  set_multicycle_path -hold 1 -through $chain_ports
}

# Test-point enables
# tp_en and tp_mode reach gates spread over the partition, like the chain ends.
uvl_io_delay out clk $chain_delay $out_min {tp_en* tp_mode}

# tp_en changes one edge before a shift edge, while scan enable is high, and
# the first capture pulse that can use the new word comes four edges after
# the change at the earliest (L = 1, one partition scan-enable stage, A first),
# so three cycles are conservative.
set tp_ports {}
foreach port [uvl_ports {tp_en*}] {
  if {[get_property $port direction] eq "output"} {
    lappend tp_ports $port
  }
}
if {[llength $tp_ports] > 0} {
  set_multicycle_path -setup 3 -through $tp_ports
  set_multicycle_path -hold 2 -through $tp_ports
}

# TAP
# tap_tms and tap_tdi are sampled on the rising edge. tap_tdo and tap_tdo_en
# leave falling-edge flops, so they have half a tck period to reach the
# tester, which samples them on the next rising edge.
uvl_io_delay in tck 6000 500 {tap_tms tap_tdi}
uvl_io_delay out tck 6000 -500 {tap_tdo tap_tdo_en}

# Resets
# rst_b_n is asserted asynchronously and released through its own reset
# synchronizer, and so is rst_n of the whole block, but a unit receives rst_n
# from the controller's reset synchronizer and times it as a port between
# units. trst_n releases only the TAP controller through a synchronizer. The
# other tck flops see the raw release, which is safe because the controller
# stays in Test-Logic-Reset for the first two rising edges after it, so they
# keep their reset values. None of the raw ports carries a timed path.
set whole_block [expr {[uvl_has apb_psel] && [uvl_has part_clk_a]}]
uvl_io_delay in clk_b 1250 $in_min {rst_b_n}
uvl_io_delay in tck 6000 500 {trst_n}
set reset_ports [uvl_ports {rst_b_n trst_n}]
if {$whole_block} {
  uvl_io_delay in clk 1250 $in_min {rst_n}
  lappend reset_ports {*}[uvl_ports rst_n]
}
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

# Asynchronous inputs
# These only enter two-flop synchronizers, so no clk relation exists to time.
set async_ports [uvl_ports {q_acceptn* q_deny* q_active* rh_ack droop_warn}]
if {[llength $async_ports] > 0} {
  set_false_path -from $async_ports
}

# Ports between units
# A unit laid out alone gets half the clk cycle on each side of a port to a
# sibling unit, so the two halves add up to one cycle when the units are
# joined. Every such path starts and ends on clk.
set half_period [expr {$clk_period / 2}]
set unit_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact $named_ports [get_full_name $port]] < 0} {
    lappend unit_inputs $port
  }
}
set unit_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $named_ports [get_full_name $port]] < 0} {
    lappend unit_outputs $port
  }
}
if {[llength $unit_inputs] > 0} {
  set_input_delay -clock clk -max $half_period $unit_inputs
  set_input_delay -clock clk -min 0 $unit_inputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -clock clk -max $half_period $unit_outputs
  set_output_delay -clock clk -min 0 $unit_outputs
}

# Hold from a sibling unit
# Hold on such a path is set by the difference between the launching and the
# capturing unit's clock trees, which a unit alone cannot see. Against an ideal
# launch clock, the capturing tree's full latency would show as a violation
# at every input flop and swamp the hold repair, so the joined timing checks
# these paths instead.
if {[llength $unit_inputs] > 0} {
  set_false_path -hold -from $unit_inputs
}

# Paths through a unit
# A path from an input port straight to an output port that leads to a
# sibling unit, or from a sibling straight to an output port, has no flop in
# this unit, so the budgets on its two ends leave it nothing. The joined
# timing of all unit layouts times these paths whole.
set data_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact {clk clk_b tck} [get_full_name $port]] < 0} {
    lappend data_inputs $port
  }
}
if {[llength $unit_outputs] > 0} {
  set_false_path -from $data_inputs -to $unit_outputs
}
if {[llength $unit_inputs] > 0} {
  set_false_path -from $unit_inputs -to [all_outputs]
}
