# Timing of uvl_top joined from the routed unit layouts
# Each unit keeps its own clock tree and extracted parasitics, and the wires
# between units are ideal. Clock trees of different units are not balanced
# against each other, so skew between units is as the unit layouts left it.

source [file join [file dirname [info script]] pnr_util.tcl]

define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib_file $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib_file
  }
}

set units_dir $::env(UNITS_DIR)
foreach unit $::env(PNR_UNITS) {
  read_verilog [file join $units_dir $unit 6_final.v]
}

# Parameter lists of the black boxes mean nothing to the netlist reader
set glue_in [open $::env(GLUE_V) r]
set glue_text [read $glue_in]
close $glue_in
regsub -all {#\(\s*(\.[A-Za-z_0-9]+\([^()]*\),?\s*)*\)} $glue_text {} glue_text
set glue_file [file join $::env(RESULTS_DIR) uvl_top_joined.v]
set glue_out [open $glue_file w]
puts -nonewline $glue_out $glue_text
close $glue_out
read_verilog $glue_file
link_design uvl_top

read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

# Unit parasitics, by instance
foreach inst [get_cells *] {
  set unit [get_property $inst ref_name]
  if {[lsearch -exact $::env(PNR_UNITS) $unit] < 0} {
    puts "pnr_report error unit_[get_full_name $inst]"
    exit 1
  }
  read_spef -path [get_full_name $inst] [file join $units_dir $unit 6_final.spef]
}

foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  puts "pnr_report setup_ws_$corner [format %.1f $setup]"
  puts "pnr_report hold_ws_$corner [format %.1f $hold]"
}
uvl_report_counts [uvl_unconstrained]
uvl_report_tck_crossings
uvl_report_clk_b

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 -format end
  report_checks -path_delay min -corner $corner -group_path_count 5 -format end
}
report_checks -path_delay max -corner WC
report_checks -path_delay min -corner BC
uvl_log_crossings
