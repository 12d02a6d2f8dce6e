# Endpoint count shared by the layout and joined reports

# Unconstrained endpoints
# Two kinds are expected and counted apart: the partition clock outputs,
# which carry generated clocks and no data, and the first stage of each
# synchronizer on an asynchronous input, whose only start points are ports
# that the SDC declares false paths.
proc uvl_unconstrained {} {
  set report_file [file join $::env(RESULTS_DIR) unconstrained.txt]
  check_setup -unconstrained_endpoints -verbose > $report_file
  set async_names {}
  foreach port [get_ports -quiet {q_acceptn* q_deny* q_active* rh_ack droop_warn}] {
    lappend async_names [get_full_name $port]
  }

  set counts [dict create unconstrained_endpoints 0 clock_outputs 0 async_first_stages 0]
  set report [open $report_file r]
  while {[gets $report line] >= 0} {
    set name [string trim $line]
    if {$name eq "" || [string match "Warning*" $line]} {
      continue
    }
    if {$name in {part_clk_a part_clk_b}} {
      dict incr counts clock_outputs
      continue
    }
    set pin [get_pins -quiet $name]
    set from_async 0
    if {[llength $pin] == 1} {
      set from_async 1
      foreach start [get_fanin -to $pin -startpoints_only -flat] {
        if {[get_full_name $start] ni $async_names} {
          set from_async 0
        }
      }
    }
    if {$from_async} {
      dict incr counts async_first_stages
    } else {
      dict incr counts unconstrained_endpoints
      puts "unconstrained endpoint $name"
    }
  }
  close $report
  return $counts
}

proc uvl_report_counts {counts} {
  dict for {key value} $counts {
    puts "pnr_report $key $value"
  }
}

# Report lines
proc uvl_report {key value} {
  puts "pnr_report $key $value"
}

# A pin or path that the SDC and the design promise must be found. Reporting
# it as zero would pass a broken crossing, so the report stops here instead.
proc uvl_fail {reason} {
  puts "pnr_report error $reason"
  exit 1
}

proc uvl_ps {time} {
  return [format %.1f [sta::time_sta_ui $time]]
}

proc uvl_clocks {names} {
  set clocks {}
  foreach name $names {
    set clock [get_clocks -quiet $name]
    if {[llength $clock] > 0} {
      lappend clocks $clock
    }
  }
  return $clocks
}

# Cells by name
# A unit netlist is flat and keeps the RTL hierarchy in its instance names
# (u_tap_handshake.u_stale_sync.sync_stage_q[0]$_DFF_PN1_), and the joined
# netlist adds the unit instance above them (u_access/...), so the patterns
# begin with a wildcard and are matched at any depth. A bracket in them must
# be written as "?", because OpenSTA reads brackets as a bus index. The flow
# places tie cells named after the flop they serve, so only a cell with all
# the given pins counts.
proc uvl_find_cell {what pattern pins} {
  set found {}
  foreach cell [get_cells -hierarchical -quiet $pattern] {
    set cell_pins {}
    foreach pin [get_pins -quiet -of_objects $cell] {
      lappend cell_pins [get_property $pin lib_pin_name]
    }
    set complete 1
    foreach pin $pins {
      if {$pin ni $cell_pins} {
        set complete 0
      }
    }
    if {$complete} {
      lappend found $cell
    }
  }
  if {[llength $found] != 1} {
    puts "uvl: [llength $found] cells with pins $pins match $pattern"
    uvl_fail "${what}_found_[llength $found]"
  }
  return [lindex $found 0]
}

proc uvl_cell_pin {cell name} {
  foreach pin [get_pins -quiet -of_objects $cell] {
    if {[get_property $pin lib_pin_name] eq $name} {
      return $pin
    }
  }
  uvl_fail "no_pin_${name}_on_[get_property $cell ref_name]"
}

# Worst path ends
# One end comes back for each path group. The next search frees them, so the
# figures of the worst one are taken at once, together with the endpoints of
# any ends that are not on a set_max_delay bound.
proc uvl_worst {from to min_max corner} {
  set worst {}
  set unbounded {}
  foreach end [find_timing_paths {*}$from {*}$to -path_delay $min_max -corner $corner] {
    if {![$end is_path_delay]} {
      lappend unbounded [get_full_name [$end pin]]
    }
    if {$worst eq {} || [$end slack] < [dict get $worst slack]} {
      set worst [dict create \
        slack [$end slack] \
        arrival [$end data_arrival_time] \
        capture_latency [$end target_clk_delay]]
    }
  }
  if {$worst ne {}} {
    dict set worst unbounded $unbounded
  }
  return $worst
}

proc uvl_worst_slack {what from to min_max corner} {
  set worst [uvl_worst $from $to $min_max $corner]
  if {$worst eq {}} {
    uvl_fail "no_${what}_path_$corner"
  }
  return [uvl_ps [dict get $worst slack]]
}

# Largest setup or hold value of a flop's data pin at a corner
# The arcs carry one value per corner and early or late delay, in the order
# of the corners.
proc uvl_check_value {cell role corner} {
  set clock_pin [uvl_cell_pin $cell CLK]
  set data_pin [uvl_cell_pin $cell D]
  set corners [sta::scenes]
  set index [lsearch -exact $corners $corner]
  set value {}
  foreach from_vertex [$clock_pin vertices] {
    set edges [$from_vertex out_edge_iterator]
    while {[$edges has_next]} {
      set edge [$edges next]
      if {[[$edge to] pin] ne $data_pin || [$edge role] ne $role} {
        continue
      }
      foreach arc [$edge timing_arcs] {
        set delays [$edge arc_delays $arc]
        if {$index < 0 || [llength $delays] != 2 * [llength $corners]} {
          uvl_fail "arc_values_${role}_$corner"
        }
        foreach delay [lrange $delays [expr {2 * $index}] [expr {2 * $index + 1}]] {
          if {$value eq {} || $delay > $value} {
            set value $delay
          }
        }
      }
    }
    $edges finish
  }
  if {$value eq {}} {
    uvl_fail "no_${role}_arc_$corner"
  }
  return $value
}

# tck crossings
# Every path between tck and the synchronous clocks must end on the SDC's
# one-period bound. A path group that ends on anything else (a clock check)
# is an error, not a slack.
proc uvl_tck_bound {what from to corner} {
  set worst [uvl_worst $from $to max $corner]
  if {$worst eq {}} {
    uvl_fail "no_${what}_path_$corner"
  }
  foreach endpoint [dict get $worst unbounded] {
    puts "uvl: $what path to $endpoint is not on the bound"
  }
  if {[llength [dict get $worst unbounded]] > 0} {
    uvl_fail "${what}_not_bounded_$corner"
  }
  return [uvl_ps [dict get $worst slack]]
}

# Stale flag and acknowledge into their first synchronizer stages
# The bound measures each path from its launching clock pin. The clock
# latencies it leaves out are read here, the launch as late arrival (the
# capture latency of the worst hold path into the launching flop) and the
# capture as the early arrival of the bound's own setup check.
proc uvl_handshake_path {what launch_pattern stage_pattern corner} {
  set launch [uvl_find_cell ${what}_launch $launch_pattern {D CLK}]
  set stage [uvl_find_cell ${what}_first_stage $stage_pattern {D CLK}]

  set path [uvl_worst [list -from $launch] [list -to [uvl_cell_pin $stage D]] max $corner]
  if {$path eq {} || [llength [dict get $path unbounded]] > 0} {
    uvl_fail "no_bounded_${what}_path_$corner"
  }
  set launch_path [uvl_worst {} [list -to [uvl_cell_pin $launch D]] min $corner]
  if {$launch_path eq {}} {
    uvl_fail "no_${what}_launch_latency_$corner"
  }
  set latency [expr {[dict get $launch_path capture_latency] - [dict get $path capture_latency]}]
  return [dict create arrival [dict get $path arrival] latency $latency stage $stage]
}

proc uvl_report_tck_crossings {} {
  set corners $::env(CORNERS)
  set sync_clocks [uvl_clocks {clk clk_b part_clk_a part_clk_b}]
  set tck [uvl_clocks tck]
  if {[llength $tck] == 0 || [llength $sync_clocks] == 0} {
    foreach corner $corners {
      foreach key {tck_to_clk_ws clk_to_tck_ws stale_arrival ack_arrival stale_ack_skew
                   stale_latency ack_latency stale_setup ack_hold} {
        uvl_report ${key}_$corner none
      }
    }
    return
  }

  uvl_report clk_period [format %.1f [get_property [get_clocks clk] period]]
  foreach corner $corners {
    uvl_report tck_to_clk_ws_$corner \
      [uvl_tck_bound tck_to_clk [list -from $tck] [list -to $sync_clocks] $corner]
    uvl_report clk_to_tck_ws_$corner \
      [uvl_tck_bound clk_to_tck [list -from $sync_clocks] [list -to $tck] $corner]

    # Only the TAP handshake crosses, so a design with tck and clk has it
    set stale [uvl_handshake_path stale *u_tap_handshake.clk_tck_rsp_stale_q* \
      *u_tap_handshake.u_stale_sync.sync_stage_q?0?* $corner]
    set ack [uvl_handshake_path ack *u_tap_handshake.clk_tck_ack_level_q* \
      *u_tap_handshake.u_ack_sync.sync_stage_q?0?* $corner]
    set stale_arrival [dict get $stale arrival]
    set ack_arrival [dict get $ack arrival]
    uvl_report stale_arrival_$corner [uvl_ps $stale_arrival]
    uvl_report ack_arrival_$corner [uvl_ps $ack_arrival]
    uvl_report stale_ack_skew_$corner [uvl_ps [expr {$stale_arrival - $ack_arrival}]]
    uvl_report stale_latency_$corner [uvl_ps [dict get $stale latency]]
    uvl_report ack_latency_$corner [uvl_ps [dict get $ack latency]]
    uvl_report stale_setup_$corner [uvl_ps [uvl_check_value [dict get $stale stage] setup $corner]]
    uvl_report ack_hold_$corner [uvl_ps [uvl_check_value [dict get $ack stage] hold $corner]]
  }
}

# clk and clk_b
# Paths between a clock of domain A (clk, part_clk_a) and one of domain B
# (clk_b, part_clk_b) carry the SDC's 50 ps alignment uncertainty. Two of
# them are named: the enable of the clk_b clock gate, and the clk_b toggle
# into the first stage of its clk synchronizer.
proc uvl_report_clk_b {} {
  set corners $::env(CORNERS)
  set domain_a [uvl_clocks {clk part_clk_a}]
  set domain_b [uvl_clocks {clk_b part_clk_b}]
  if {[llength $domain_a] == 0 || [llength $domain_b] == 0} {
    foreach corner $corners {
      foreach key {ab_setup_ws ab_hold_ws clk_b_gate_setup_ws clk_b_gate_hold_ws
                   clk_b_toggle_hold_ws} {
        uvl_report ${key}_$corner none
      }
    }
    return
  }

  # clk_b enters only at the OCC, which has the gate and the synchronizer
  set gate [uvl_find_cell clk_b_gate *u_gate_b.u_icg* {CLK ENA GCLK}]
  set toggle_stage [uvl_find_cell clk_b_toggle_stage *u_toggle_sync.sync_stage_q?0?* {D CLK}]

  foreach corner $corners {
    foreach {min_max check} {max setup min hold} {
      set slacks [list \
        [uvl_worst_slack a_to_b_$check [list -from $domain_a] [list -to $domain_b] $min_max $corner] \
        [uvl_worst_slack b_to_a_$check [list -from $domain_b] [list -to $domain_a] $min_max $corner]]
      uvl_report ab_${check}_ws_$corner [tcl::mathfunc::min {*}$slacks]
      uvl_report clk_b_gate_${check}_ws_$corner [uvl_worst_slack clk_b_gate_$check \
        [list -from $domain_a] [list -to [uvl_cell_pin $gate ENA]] $min_max $corner]
    }
    uvl_report clk_b_toggle_hold_ws_$corner [uvl_worst_slack clk_b_toggle_hold \
      [list -from $domain_b] [list -to [uvl_cell_pin $toggle_stage D]] min $corner]
  }
}

# Crossing paths, for the log
proc uvl_log_crossings {} {
  set sync_clocks [uvl_clocks {clk clk_b part_clk_a part_clk_b}]
  set tck [uvl_clocks tck]
  set domain_a [uvl_clocks {clk part_clk_a}]
  set domain_b [uvl_clocks {clk_b part_clk_b}]
  foreach corner $::env(CORNERS) {
    if {[llength $tck] > 0 && [llength $sync_clocks] > 0} {
      report_checks -from $tck -to $sync_clocks -corner $corner
      report_checks -from $sync_clocks -to $tck -corner $corner
    }
    if {[llength $domain_a] > 0 && [llength $domain_b] > 0} {
      foreach min_max {max min} {
        report_checks -from $domain_a -to $domain_b -path_delay $min_max -corner $corner \
          -format full_clock_expanded
        report_checks -from $domain_b -to $domain_a -path_delay $min_max -corner $corner \
          -format full_clock_expanded
      }
    }
  }
}
