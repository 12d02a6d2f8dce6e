# Gate-level netlist of the reference partition for kyupy
# Simple two-input gates and multiplexers keep the netlist readable by kyupy's
# Verilog loader, and flop enables become multiplexers on D.

yosys read_slang -f $::env(REFPART_F) --top uvl_rp_top
yosys hierarchy -top uvl_rp_top

# With REFPART_TIE set, tp_en and tp_mode become internal nets tied to zero, so
# the test points pass their nets through and are optimized away. The flops keep
# the names they have without a wrapper, so the stitching is the same.
if {[info exists ::env(REFPART_TIE)] && $::env(REFPART_TIE) ne ""} {
  yosys delete -port uvl_rp_top/tp_en uvl_rp_top/tp_mode
  yosys cd uvl_rp_top
  yosys connect -set tp_en 16'h0000
  yosys connect -set tp_mode 1'b0
  yosys cd
}

yosys synth -flatten -top uvl_rp_top -noabc
yosys dfflegalize -cell \$_DFF_PN0_ x -cell \$_DFF_PN1_ x
yosys abc -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX
yosys opt_clean -purge
yosys tee -o $::env(NETLIST).stat stat
yosys write_verilog -noattr -noexpr $::env(NETLIST)
