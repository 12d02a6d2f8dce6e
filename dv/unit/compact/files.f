rtl/uvl_table_pkg.sv
rtl/uvl_pkg.sv
rtl/uvl_compact.sv
rtl/check/uvl_compact_check.sv
dv/unit/compact/tb_compact.vlt
dv/unit/compact/tb_compact.sv
