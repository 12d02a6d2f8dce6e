rtl/check/uvl_handshake_check.sv
rtl/check/uvl_prpg_check.sv
rtl/check/uvl_decomp_check.sv
rtl/check/uvl_xmask_check.sv
rtl/check/uvl_compact_check.sv
rtl/check/uvl_misr_check.sv
rtl/check/uvl_store_check.sv
rtl/check/uvl_store_table_check.sv
rtl/check/uvl_store_stream_check.sv
rtl/check/uvl_store_inject_check.sv
rtl/check/uvl_access_check.sv
rtl/check/uvl_tap_check.sv
rtl/check/uvl_seq_check.sv
rtl/check/uvl_occ_check.sv
rtl/check/uvl_isol_check.sv
rtl/check/uvl_guard_check.sv
rtl/check/uvl_guard_stimulus_check.sv
rtl/check/uvl_guard_stream_check.sv
rtl/check/uvl_guard_count_check.sv
rtl/check/uvl_diag_check.sv
rtl/check/uvl_fifo_check.sv
rtl/check/uvl_top_check.sv
rtl/check/uvl_binds.sv
rtl/check/uvl_cover_seq.sv
rtl/check/uvl_cover_occ.sv
rtl/check/uvl_cover_guard.sv
rtl/check/uvl_cover_health.sv
rtl/check/uvl_cover_backstop.sv
rtl/check/uvl_cover_count.sv
rtl/check/uvl_cover_access.sv
rtl/check/uvl_cover_xmask.sv
rtl/check/uvl_cover_diag.sv
rtl/check/uvl_cover_handshake.sv
rtl/check/uvl_cover_compact.sv
rtl/check/uvl_cover_misr.sv
rtl/check/uvl_cover_stimulus.sv
rtl/check/uvl_cover_binds.sv
