rtl/uvl_table_pkg.sv
rtl/uvl_pkg.sv
rtl/uvl_xmask.sv
rtl/check/uvl_xmask_check.sv
rtl/check/uvl_cover_xmask.sv
dv/unit/xmask/tb_xmask.sv
