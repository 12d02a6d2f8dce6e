rtl/uvl_table_pkg.sv
rtl/uvl_pkg.sv
rtl/wrap/uvl_clock_gate.sv
rtl/wrap/uvl_sync.sv
rtl/wrap/uvl_reset_sync.sv
rtl/uvl_occ.sv
rtl/check/uvl_occ_check.sv
rtl/check/uvl_cover_occ.sv
dv/unit/occ/tb_occ.sv
