# Slow-corner timing of the floorplan netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_1_floorplan.odb 2_1_floorplan.sdc

set corner WC
set path_count 10

# Every check
report_worst_slack -max -digits 1
report_tns -digits 1
check_setup -verbose -unconstrained_endpoints

# Data paths only
# Recovery checks wait for placement, because the reset net is not buffered
# until then and its slew here means nothing.
set sta_recovery_removal_checks_enabled 0
report_worst_slack -max -digits 1
report_tns -digits 1

# Hold at both corners
# The clocks are still ideal, so these figures are for reference only. The
# clock tree and the layout's hold repair decide hold.
foreach hold_corner {WC BC} {
  puts [format "worst hold slack %s %.1f" $hold_corner [worst_slack -min -corner $hold_corner]]
  set hold_ends [find_timing_paths -path_delay min -corner $hold_corner \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
  set hold_ports 0
  foreach path_end $hold_ends {
    if {[get_property [get_property $path_end endpoint] is_port]} {
      incr hold_ports
    }
  }
  puts "hold endpoints below zero $hold_corner [llength $hold_ends], ports $hold_ports"
}

# Worst paths
puts "slack_ps depth launch_clock capture_clock startpoint endpoint"
set path_ends [find_timing_paths -path_delay max -corner $corner \
  -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
foreach path_end [lrange $path_ends 0 [expr {$path_count - 1}]] {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  # The launching flop's output is not a logic level
  if {![get_property [get_property $path_end startpoint] is_port]} {
    incr depth -1
  }
  puts [format "%.1f %d %s %s %s %s" [get_property $path_end slack] $depth \
    [get_full_name [get_property $path_end startpoint_clock]] \
    [get_full_name [get_property $path_end endpoint_clock]] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}
report_checks -path_delay max -corner $corner -fields {fanout slew cap}

# Paths between units
# The unit layouts time each unit alone against a half-cycle budget at its
# ports, so we list the worst register-to-register path of every pair of
# units for comparison with the joined timing of the routed units.
set unit_registers {}
foreach register [all_registers -cells] {
  if {[regexp {^(u_[^.]+)[.]} [get_full_name $register] -> unit]} {
    dict lappend unit_registers $unit $register
  }
}
set unit_paths {}
foreach from_unit [dict keys $unit_registers] {
  foreach to_unit [dict keys $unit_registers] {
    if {$from_unit eq $to_unit} {
      continue
    }
    foreach path_end [find_timing_paths -path_delay max -corner $corner \
        -from [dict get $unit_registers $from_unit] -to [dict get $unit_registers $to_unit]] {
      lappend unit_paths [list [get_property $path_end slack] $from_unit $to_unit \
        [get_full_name [get_property $path_end startpoint]] \
        [get_full_name [get_property $path_end endpoint]]]
    }
  }
}
puts "slack_ps from_unit to_unit startpoint endpoint"
foreach unit_path [lsort -real -index 0 $unit_paths] {
  puts [format "%.1f %s %s %s %s" {*}$unit_path]
}

# Size
report_cell_usage
puts "flops: [llength [all_registers -edge_triggered]]"

if {[worst_slack -max] < 0} {
  puts "synth: negative setup slack"
  exit 1
}
