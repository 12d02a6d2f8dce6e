[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D FORMAL -U SYNTHESIS uvl_table_pkg.sv uvl_pkg.sv uvl_clock_gate.sv uvl_sync.sv uvl_reset_sync.sv uvl_occ.sv uvl_occ_formal.sv --top uvl_occ_formal
read_verilog -formal uvl_occ_formal_clocks.v
prep -flatten -top uvl_occ_formal_clocks

[files]
../../rtl/uvl_table_pkg.sv
../../rtl/uvl_pkg.sv
../../rtl/wrap/uvl_clock_gate.sv
../../rtl/wrap/uvl_sync.sv
../../rtl/wrap/uvl_reset_sync.sv
../../rtl/uvl_occ.sv
uvl_occ_formal.sv
uvl_occ_formal_clocks.v
