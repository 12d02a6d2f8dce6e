# uvl_seq, uvl_isol and uvl_guard with free inputs at small sizes, proved by
# k-induction at depth 4, so every property holds in every reachable cycle.
# An abort or BIST fault once every port has accepted, and a Q-channel timeout
# of the entry's answer wait, reach rh_req within 256 cycles. The backstop
# decides on the safe state only in a run whose ports have all accepted or
# whose entry answer wait has timed out.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL uvl_table_pkg.sv uvl_pkg.sv uvl_sync.sv uvl_seq_window.sv uvl_seq_capture.sv uvl_seq_toggle.sv uvl_seq_slot.sv uvl_seq_stream.sv uvl_seq.sv uvl_isol.sv uvl_guard_timer.sv uvl_guard_watchdog.sv uvl_guard_compare.sv uvl_guard_stimulus.sv uvl_guard_stream.sv uvl_guard_count.sv uvl_guard_health.sv uvl_guard_clear.sv uvl_guard_rail.sv uvl_guard_shadow.sv uvl_guard_log.sv uvl_guard_backstop.sv uvl_guard.sv uvl_abort_formal.sv --top uvl_abort_formal
prep -flatten -top uvl_abort_formal
cutpoint w:u_guard.check_cause w:u_guard.check_cause_inv w:u_guard.shadow_compare_fail w:u_guard.shadow_cause_inv_q w:u_guard.shadow_split_q w:u_guard.count_retry_pending_q w:u_guard.compare_valid_q2 w:u_guard.compare_interval_q2 w:u_guard.compare_rail_a_pass_q2 w:u_guard.compare_rail_b_fail_q2 w:u_guard.compare_diag_q2 w:u_guard.compare_no_table_q2 w:u_guard.count_flush_seen_q w:u_guard.count_retry_wait_q
opt_clean

[files]
../../rtl/uvl_table_pkg.sv
../../rtl/uvl_pkg.sv
../../rtl/wrap/uvl_sync.sv
../../rtl/uvl_seq_window.sv
../../rtl/uvl_seq_capture.sv
../../rtl/uvl_seq_toggle.sv
../../rtl/uvl_seq_slot.sv
../../rtl/uvl_seq_stream.sv
../../rtl/uvl_seq.sv
../../rtl/uvl_isol.sv
../../rtl/uvl_guard_timer.sv
../../rtl/uvl_guard_watchdog.sv
../../rtl/uvl_guard_compare.sv
../../rtl/uvl_guard_stimulus.sv
../../rtl/uvl_guard_stream.sv
../../rtl/uvl_guard_count.sv
../../rtl/uvl_guard_health.sv
../../rtl/uvl_guard_clear.sv
../../rtl/uvl_guard_rail.sv
../../rtl/uvl_guard_shadow.sv
../../rtl/uvl_guard_log.sv
../../rtl/uvl_guard_backstop.sv
../../rtl/uvl_guard.sv
uvl_abort_formal.sv
