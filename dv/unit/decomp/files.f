rtl/uvl_table_pkg.sv
rtl/uvl_pkg.sv
rtl/uvl_decomp.sv
rtl/uvl_prpg.sv
rtl/check/uvl_decomp_check.sv
rtl/check/uvl_prpg_check.sv
dv/unit/decomp/tb_decomp.sv
