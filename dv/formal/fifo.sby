[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL uvl_table_pkg.sv uvl_pkg.sv uvl_fifo.sv uvl_diag.sv uvl_fifo_formal.sv --top uvl_fifo_formal
prep -flatten -top uvl_fifo_formal
cutpoint w:u_diag.diag_result_valid_q1 w:u_diag.diag_result_fail_q1
opt_clean

[files]
../../rtl/uvl_table_pkg.sv
../../rtl/uvl_pkg.sv
../../rtl/wrap/uvl_fifo.sv
../../rtl/uvl_diag.sv
uvl_fifo_formal.sv
