rtl/uvl_table_pkg.sv
rtl/uvl_pkg.sv
rtl/uvl_tap_pkg.sv
rtl/wrap/uvl_sync.sv
rtl/wrap/uvl_reset_sync.sv
rtl/wrap/uvl_handshake.sv
rtl/uvl_tap_ctrl.sv
rtl/uvl_tap_ir.sv
rtl/uvl_tap_access.sv
rtl/uvl_tap.sv
rtl/uvl_access_regs.sv
rtl/uvl_access.sv
rtl/check/uvl_handshake_check.sv
rtl/check/uvl_access_check.sv
rtl/check/uvl_tap_check.sv
rtl/check/uvl_cover_access.sv
rtl/check/uvl_cover_handshake.sv
dv/unit/tap/tb_tap.sv
