rtl/uvl_table_pkg.sv
rtl/uvl_pkg.sv
rtl/wrap/uvl_clock_gate.sv
rtl/wrap/uvl_sync.sv
rtl/wrap/uvl_reset_sync.sv
rtl/uvl_seq_window.sv
rtl/uvl_seq_capture.sv
rtl/uvl_seq_toggle.sv
rtl/uvl_seq_slot.sv
rtl/uvl_seq_stream.sv
rtl/uvl_seq.sv
rtl/uvl_occ.sv
rtl/check/uvl_seq_check.sv
rtl/check/uvl_occ_check.sv
rtl/check/uvl_cover_seq.sv
rtl/check/uvl_cover_occ.sv
dv/unit/seq/seq_env.sv
dv/unit/seq/tb_seq.sv
