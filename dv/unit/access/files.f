rtl/uvl_pkg.sv
rtl/uvl_access_regs.sv
rtl/uvl_access.sv
rtl/check/uvl_access_check.sv
dv/unit/access/tb_access.sv
