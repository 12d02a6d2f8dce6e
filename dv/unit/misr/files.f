rtl/uvl_table_pkg.sv
rtl/uvl_pkg.sv
rtl/uvl_misr.sv
rtl/check/uvl_misr_check.sv
dv/unit/misr/tb_misr.vlt
dv/unit/misr/tb_misr.sv
