rtl/wrap/uvl_clock_gate.sv
rtl/wrap/uvl_sync.sv
rtl/wrap/uvl_reset_sync.sv
rtl/wrap/uvl_handshake.sv
rtl/check/uvl_handshake_check.sv
rtl/check/uvl_cover_handshake.sv
dv/unit/wrap/tb_wrap.sv
