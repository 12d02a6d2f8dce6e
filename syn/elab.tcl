# Structural checks on the elaborated design

set top_list $::env(TOP_F)
set top_name $::env(TOP)
set build_dir $::env(BUILD)
file mkdir $build_dir

# Behavioural elaboration
# SYNTHESIS is undefined so that the clock gate elaborates to its latch model
# rather than the library cell, which keeps that latch visible to the check.
yosys read_slang -U SYNTHESIS -f $top_list --top $top_name
yosys hierarchy -check -top $top_name
yosys proc

# Latches
yosys select -assert-none t:\$*latch* a:src=*/uvl_clock_gate.sv:* %d

# Loops, undriven and multiply driven nets
yosys flatten
yosys check -assert

# Unassigned variable bits
# The frontend ties variable bits that nothing assigns to x through a buffer,
# which check counts as driven, so we look for those buffers in the netlist.
set netlist_file [file join $build_dir elab.il]
yosys write_rtlil $netlist_file
set netlist [open $netlist_file r]
set cell_type ""
set x_driven 0
set unassigned {}
while {[gets $netlist line] >= 0} {
  if {[regexp {^\s*cell (\S+) } $line -> type]} {
    set cell_type $type
    set x_driven 0
  } elseif {$cell_type eq "\$buf" && [regexp {^\s*connect \\A [0-9]+'x+$} $line]} {
    set x_driven 1
  } elseif {$x_driven && [regexp {^\s*connect \\Y (.*)$} $line -> target]} {
    lappend unassigned $target
    set x_driven 0
  }
}
close $netlist
if {[llength $unassigned] > 0} {
  error "variable bits never assigned: [join $unassigned {, }]"
}

# Library clock gate
yosys design -reset
set stub_file [file join $build_dir icg_stub.v]
set stub [open $stub_file w]
puts $stub "(* blackbox *) module ICGx1_ASAP7_75t_R (input CLK, input ENA, input SE, output GCLK); endmodule"
close $stub
yosys read_verilog -lib $stub_file
yosys read_slang -f $top_list --top $top_name
yosys hierarchy -check -top $top_name
yosys proc
yosys select -assert-none t:\$*latch*
yosys flatten
yosys check -assert
