// Checker binds
// verilog_format: off
bind uvl_handshake uvl_handshake_check #(.REQ_WIDTH(REQ_WIDTH), .RSP_WIDTH(RSP_WIDTH)) u_handshake_check (.*);
// verilog_format: on
bind uvl_prpg uvl_prpg_check u_prpg_check (.*);
bind uvl_decomp uvl_decomp_check u_decomp_check (.*);
bind uvl_xmask uvl_xmask_check u_xmask_check (.*);
bind uvl_compact uvl_compact_check u_compact_check (.*);
bind uvl_misr uvl_misr_check u_misr_check (.*);
bind uvl_store uvl_store_check u_store_check (.*);
bind uvl_store_table uvl_store_table_check u_store_table_check (.*);
bind uvl_store_stream uvl_store_stream_check u_store_stream_check (.*);
bind uvl_decomp uvl_store_inject_check u_store_inject_check (.*);
bind uvl_access uvl_access_check u_access_check (.*);
bind uvl_tap uvl_tap_check u_tap_check (.*);
bind uvl_isol uvl_isol_check #(.NUM_QPORTS(NUM_QPORTS)) u_isol_check (.*);
bind uvl_guard uvl_guard_check u_guard_check (.*);
bind uvl_guard_stimulus uvl_guard_stimulus_check u_guard_stimulus_check (.*);
bind uvl_guard_stream uvl_guard_stream_check u_guard_stream_check (.*);
bind uvl_guard_count uvl_guard_count_check u_guard_count_check (.*);
bind uvl_diag uvl_diag_check u_diag_check (.*);
bind uvl_fifo uvl_fifo_check #(.DEPTH(DEPTH)) u_fifo_check (.*);
bind uvl_seq uvl_seq_check #(.SCAN_EN_PART_STAGES(SCAN_EN_PART_STAGES)) u_seq_check (.*);
bind uvl_occ uvl_occ_check u_occ_check (.*);
bind uvl_top uvl_top_check #(.NUM_QPORTS(NUM_QPORTS)) u_top_check (.*);
