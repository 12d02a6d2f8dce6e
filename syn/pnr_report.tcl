# Routing and per-corner timing of a finished layout, one "key value" a line

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] pnr_util.tcl]

load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Parasitics
# The flow extracts the routed design with the platform's RCX rules. Without
# that file the figures below would come from estimates, so we stop.
set spef_file [file join $::env(RESULTS_DIR) 6_final.spef]
if {![file exists $spef_file]} {
  puts "pnr_report error no_spef"
  exit 1
}
read_spef $spef_file

# Recovery and removal on the routed, buffered reset nets
set sta_recovery_removal_checks_enabled 1

# Routing
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pin_count [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pin_count < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts "pnr_report signal_nets $signal_nets"
puts "pnr_report unrouted_nets $unrouted_nets"

# Size
set cell_count 0
set flop_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] ne "CORE"} {
    continue
  }
  incr cell_count
  if {[$master isSequential]} {
    incr flop_count
  }
}
puts "pnr_report cells $cell_count"
puts "pnr_report sequential $flop_count"
set dbu [$block getDbUnitsPerMicron]
puts "pnr_report core_area_um2 [format %.1f [expr {double([[$block getCoreArea] area]) / $dbu / $dbu}]]"
puts "pnr_report design_area_um2 [format %.1f [expr {[rsz::design_area] * 1e12}]]"

# Timing per corner
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  puts "pnr_report setup_ws_$corner [format %.1f $setup]"
  puts "pnr_report hold_ws_$corner [format %.1f $hold]"
}

# Unconstrained endpoints
uvl_report_counts [uvl_unconstrained]

# Clock crossings
uvl_report_tck_crossings
uvl_report_clk_b

# Worst paths, for the log
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 3 -format end
  report_checks -path_delay min -corner $corner -group_path_count 3 -format end
}
report_checks -path_delay max -corner WC -fields {fanout cap slew}
report_checks -path_delay min -corner BC
uvl_log_crossings
