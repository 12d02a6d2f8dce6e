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
