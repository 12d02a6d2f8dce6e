rtl/uvl_table_pkg.sv
rtl/uvl_pkg.sv
rtl/uvl_prpg.sv
rtl/check/uvl_prpg_check.sv
dv/unit/prpg/tb_prpg.sv
