rtl/uvl_table_pkg.sv
rtl/uvl_pkg.sv
rtl/uvl_tap_pkg.sv
rtl/wrap/uvl_clock_gate.sv
rtl/wrap/uvl_sync.sv
rtl/wrap/uvl_reset_sync.sv
rtl/wrap/uvl_handshake.sv
rtl/wrap/uvl_fifo.sv
rtl/uvl_tap_ctrl.sv
rtl/uvl_tap_ir.sv
rtl/uvl_tap_access.sv
rtl/uvl_tap.sv
rtl/uvl_access_regs.sv
rtl/uvl_access.sv
rtl/uvl_seq_window.sv
rtl/uvl_seq_capture.sv
rtl/uvl_seq_toggle.sv
rtl/uvl_seq_slot.sv
rtl/uvl_seq_stream.sv
rtl/uvl_seq.sv
rtl/uvl_decomp.sv
rtl/uvl_prpg.sv
rtl/uvl_xmask.sv
rtl/uvl_compact.sv
rtl/uvl_misr.sv
rtl/uvl_store_secded.sv
rtl/uvl_store_read.sv
rtl/uvl_store_table.sv
rtl/uvl_store_topup.sv
rtl/uvl_store_stream.sv
rtl/uvl_store.sv
rtl/uvl_occ.sv
rtl/uvl_isol.sv
rtl/uvl_guard_timer.sv
rtl/uvl_guard_watchdog.sv
rtl/uvl_guard_compare.sv
rtl/uvl_guard_stimulus.sv
rtl/uvl_guard_stream.sv
rtl/uvl_guard_count.sv
rtl/uvl_guard_health.sv
rtl/uvl_guard_clear.sv
rtl/uvl_guard_rail.sv
rtl/uvl_guard_shadow.sv
rtl/uvl_guard_log.sv
rtl/uvl_guard_backstop.sv
rtl/uvl_guard.sv
rtl/uvl_diag.sv
rtl/uvl_top.sv
