# Gate netlist of one BIST unit for the self-fault campaign

set unit $::env(UNIT)

yosys read_slang -U SYNTHESIS -f $::env(TOP_F) --top $unit
yosys synth -flatten -top $unit -noabc
yosys dfflegalize -cell \$_DFF_PN0_ x -cell \$_DFF_PN1_ x -cell \$_DFF_P_ x
yosys abc -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX
yosys opt_clean -purge
yosys tee -o $::env(NETLIST).stat stat
yosys write_json $::env(NETLIST)
