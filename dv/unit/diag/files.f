rtl/uvl_table_pkg.sv
rtl/uvl_pkg.sv
rtl/wrap/uvl_fifo.sv
rtl/uvl_diag.sv
rtl/check/uvl_fifo_check.sv
rtl/check/uvl_diag_check.sv
rtl/check/uvl_cover_diag.sv
dv/unit/diag/tb_diag.sv
