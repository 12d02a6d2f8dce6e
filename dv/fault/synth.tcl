# Gate-level netlist of the reference partition for kyupy
# Simple two-input gates and multiplexers keep the netlist readable by kyupy's
# Verilog loader, and flop enables become multiplexers on D. REFPART_TOP and
# REFPART_EXTRA select the wrapper that ties the test points off.

set top uvl_rp_top
if {[info exists ::env(REFPART_TOP)]} { set top $::env(REFPART_TOP) }
set extra ""
if {[info exists ::env(REFPART_EXTRA)]} { set extra $::env(REFPART_EXTRA) }

yosys read_slang -f $::env(REFPART_F) {*}$extra --top $top
yosys synth -flatten -top $top -noabc
yosys dfflegalize -cell \$_DFF_PN0_ x -cell \$_DFF_PN1_ x
yosys abc -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX
yosys opt_clean -purge
yosys tee -o $::env(NETLIST).stat stat
yosys write_verilog -noattr -noexpr $::env(NETLIST)
