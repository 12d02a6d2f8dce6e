rtl/uvl_table_pkg.sv
rtl/uvl_pkg.sv
rtl/wrap/uvl_sync.sv
rtl/uvl_isol.sv
rtl/check/uvl_isol_check.sv
dv/unit/isol/tb_isol_env.sv
dv/unit/isol/tb_isol.sv
