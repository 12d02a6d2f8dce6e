// Self-checks, retry policy and the sticky result log
//
// The guard compares each interval signature on two independent trees,
// counts what the run actually did against the complemented configuration
// copy, watches every wait of the run and the health of the other units, and
// classifies the run into the log and the dual-rail error, whose two rails
// are built apart and fed from two copies of the cause path. A final fail can
// be re-run for diagnostics. Every reason to end a run early leaves through
// exit_run, and our own backstop forces the safe state if the reset handoff
// does not follow.
module uvl_guard
  import uvl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cfg_t                          access_unit_cfg,
    input cfg_len_t                      access_guard_cfg_inv,
    input cmd_t                          access_unit_cmd,
    input seq_guard_t                    seq_guard_events,
    input seq_state_e                    seq_guard_state,
    input status_t                       seq_access_status,
    input seq_unload_t                   seq_unload_tag,
    input seq_prpg_t                     seq_prpg_ctrl,
    input record_head_t                  store_guard_record,
    input store_guard_t                  store_guard_status,
    input store_state_e                  store_guard_state,
    input prpg_guard_t                   prpg_guard_parity,
    input decomp_prpg_t                  decomp_prpg_inject,
    input decomp_guard_t                 decomp_guard_stream,
    input misr_guard_t                   misr_guard_sig,
    input occ_guard_t                    occ_guard_events,
    input occ_state_e                    occ_guard_state,
    input isol_guard_t                   isol_guard_status,
    input isol_state_e                   isol_guard_state,
    input logic          [TP_GROUPS-1:0] access_unit_tp,
    input logic          [TP_GROUPS-1:0] tp_en,
    input logic                          tp_mode,

    output guard_seq_t  guard_seq_ctrl,
    output guard_diag_t guard_diag_ctrl,
    output guard_isol_t guard_isol_force,
    output log_t        guard_access_log,
    output logic        safe_err_p,
    output logic        safe_err_n
);

  // Compare
  logic                     compare_valid_q1;
  logic    [INTERVAL_W-1:0] compare_interval_q1;
  logic    [    MISR_W-1:0] compare_signature_q1;
  logic                     compare_valid_q2;
  logic    [INTERVAL_W-1:0] compare_interval_q2;
  logic                     compare_rail_a_pass_q2;
  logic                     compare_rail_b_fail_q2;
  logic                     compare_diag_q2;
  logic                     compare_no_table_q2;

  // Watchdogs
  logic                     watchdog_qch_expired_q;
  logic                     watchdog_otp_expired_q;
  logic                     watchdog_ack_expired_q;
  logic                     watchdog_progress_expired_q;
  logic                     watchdog_qch_expired_inv_q;
  logic                     watchdog_otp_expired_inv_q;
  logic                     watchdog_ack_expired_inv_q;
  logic                     watchdog_progress_expired_inv_q;

  // Health
  logic                     health_onehot_error_q;
  logic                     health_prpg_parity_error_q;
  logic                     health_misr_parity_error_q;
  logic                     health_phase_error_q;
  logic                     health_otp_uncorrectable_q;
  logic                     health_otp_bad_header_q;
  logic                     health_record_index_error_q;
  logic                     health_test_point_error_q;
  logic                     health_run_status_error_q;
  logic                     health_idle_error_q;
  logic                     health_onehot_error_inv_q;
  logic                     health_prpg_parity_error_inv_q;
  logic                     health_misr_parity_error_inv_q;
  logic                     health_phase_error_inv_q;
  logic                     health_otp_uncorrectable_inv_q;
  logic                     health_otp_bad_header_inv_q;
  logic                     health_record_index_error_inv_q;
  logic                     health_test_point_error_inv_q;
  logic                     health_run_status_error_inv_q;
  logic                     health_idle_error_inv_q;

  // Counts
  logic                     count_error_q;
  logic                     count_index_error_q;
  logic                     count_config_error_q;
  logic                     count_error_inv_q;
  logic                     count_index_error_inv_q;
  logic                     count_config_error_inv_q;
  logic                     count_toggle_error_q;
  logic                     count_toggle_error_inv_q;
  logic                     count_train_error_q;
  logic                     count_train_error_inv_q;
  logic                     count_stream_parity_error_q;
  logic                     count_stream_parity_error_inv_q;
  logic                     count_stream_length_error_q;
  logic                     count_stream_length_error_inv_q;
  logic                     count_flush_seen_q;
  logic                     count_retry_wait_q;
  logic                     count_retry_pending_q;
  logic                     count_tp_commit_edge;

  // Run state
  logic                     log_run_start;
  logic                     log_in_run;
  logic                     log_run_end;
  logic                     log_run_stale;
  logic                     log_exit_run_q;
  logic                     log_stop_q;
  logic                     log_retry_q;
  logic    [INTERVAL_W-1:0] log_retry_interval_q;
  logic                     log_qch_timeout_q;
  logic    [   CAUSE_W-1:0] log_cause_new;
  logic    [   CAUSE_W-1:0] log_cause_q;
  logic                     log_mode_bist;
  logic                     log_record_q;
  result_e                  log_result_class;

  // Second copy
  logic                     shadow_compare_fail;
  logic    [   CAUSE_W-1:0] shadow_cause_inv_q;
  logic                     shadow_split_q;
  logic                     shadow_record_inv_q;
  logic    [           2:0] shadow_result_low;
  logic                     shadow_record_error_q;
  logic                     shadow_record_error_inv_q;
  logic                     shadow_exit_inv_q;

  // Backstop
  logic                     backstop_run_lock_q;

  logic    [   CAUSE_W-1:0] check_cause;
  logic    [   CAUSE_W-1:0] check_cause_inv;

  uvl_guard_compare u_compare (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_guard_events      (seq_guard_events),
      .seq_unload_tag        (seq_unload_tag),
      .store_guard_record    (store_guard_record),
      .misr_guard_sig        (misr_guard_sig),
      .compare_valid_q1      (compare_valid_q1),
      .compare_interval_q1   (compare_interval_q1),
      .compare_signature_q1  (compare_signature_q1),
      .compare_valid_q2      (compare_valid_q2),
      .compare_interval_q2   (compare_interval_q2),
      .compare_rail_a_pass_q2(compare_rail_a_pass_q2),
      .compare_rail_b_fail_q2(compare_rail_b_fail_q2),
      .compare_diag_q2       (compare_diag_q2),
      .compare_no_table_q2   (compare_no_table_q2)
  );

  uvl_guard_watchdog u_watchdog (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .access_unit_cfg                (access_unit_cfg),
      .seq_guard_events               (seq_guard_events),
      .store_guard_status             (store_guard_status),
      .isol_guard_status              (isol_guard_status),
      .occ_guard_events               (occ_guard_events),
      .log_run_start                  (log_run_start),
      .log_in_run                     (log_in_run),
      .log_exit_run_q                 (log_exit_run_q),
      .log_stop_q                     (log_stop_q),
      .count_flush_seen_q             (count_flush_seen_q),
      .watchdog_qch_expired_q         (watchdog_qch_expired_q),
      .watchdog_otp_expired_q         (watchdog_otp_expired_q),
      .watchdog_ack_expired_q         (watchdog_ack_expired_q),
      .watchdog_progress_expired_q    (watchdog_progress_expired_q),
      .watchdog_qch_expired_inv_q     (watchdog_qch_expired_inv_q),
      .watchdog_otp_expired_inv_q     (watchdog_otp_expired_inv_q),
      .watchdog_ack_expired_inv_q     (watchdog_ack_expired_inv_q),
      .watchdog_progress_expired_inv_q(watchdog_progress_expired_inv_q)
  );

  uvl_guard_health u_health (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .seq_guard_state                (seq_guard_state),
      .occ_guard_state                (occ_guard_state),
      .isol_guard_state               (isol_guard_state),
      .store_guard_state              (store_guard_state),
      .prpg_guard_parity              (prpg_guard_parity),
      .misr_guard_sig                 (misr_guard_sig),
      .occ_guard_events               (occ_guard_events),
      .store_guard_status             (store_guard_status),
      .access_unit_cfg                (access_unit_cfg),
      .store_guard_record             (store_guard_record),
      .guard_isol_force               (guard_isol_force),
      .seq_access_status              (seq_access_status),
      .count_tp_commit_edge           (count_tp_commit_edge),
      .access_unit_tp                 (access_unit_tp),
      .tp_en                          (tp_en),
      .tp_mode                        (tp_mode),
      .log_result_class               (log_result_class),
      .health_onehot_error_q          (health_onehot_error_q),
      .health_prpg_parity_error_q     (health_prpg_parity_error_q),
      .health_misr_parity_error_q     (health_misr_parity_error_q),
      .health_phase_error_q           (health_phase_error_q),
      .health_otp_uncorrectable_q     (health_otp_uncorrectable_q),
      .health_otp_bad_header_q        (health_otp_bad_header_q),
      .health_record_index_error_q    (health_record_index_error_q),
      .health_test_point_error_q      (health_test_point_error_q),
      .health_run_status_error_q      (health_run_status_error_q),
      .health_idle_error_q            (health_idle_error_q),
      .health_onehot_error_inv_q      (health_onehot_error_inv_q),
      .health_prpg_parity_error_inv_q (health_prpg_parity_error_inv_q),
      .health_misr_parity_error_inv_q (health_misr_parity_error_inv_q),
      .health_phase_error_inv_q       (health_phase_error_inv_q),
      .health_otp_uncorrectable_inv_q (health_otp_uncorrectable_inv_q),
      .health_otp_bad_header_inv_q    (health_otp_bad_header_inv_q),
      .health_record_index_error_inv_q(health_record_index_error_inv_q),
      .health_test_point_error_inv_q  (health_test_point_error_inv_q),
      .health_run_status_error_inv_q  (health_run_status_error_inv_q),
      .health_idle_error_inv_q        (health_idle_error_inv_q)
  );

  uvl_guard_count u_count (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .access_unit_cfg                (access_unit_cfg),
      .access_guard_cfg_inv           (access_guard_cfg_inv),
      .seq_guard_events               (seq_guard_events),
      .seq_prpg_ctrl                  (seq_prpg_ctrl),
      .store_guard_record             (store_guard_record),
      .occ_guard_events               (occ_guard_events),
      .decomp_prpg_inject             (decomp_prpg_inject),
      .decomp_guard_stream            (decomp_guard_stream),
      .log_run_start                  (log_run_start),
      .log_in_run                     (log_in_run),
      .log_run_end                    (log_run_end),
      .log_exit_run_q                 (log_exit_run_q),
      .log_stop_q                     (log_stop_q),
      .log_retry_q                    (log_retry_q),
      .log_retry_interval_q           (log_retry_interval_q),
      .compare_valid_q1               (compare_valid_q1),
      .compare_interval_q1            (compare_interval_q1),
      .count_error_q                  (count_error_q),
      .count_index_error_q            (count_index_error_q),
      .count_config_error_q           (count_config_error_q),
      .count_error_inv_q              (count_error_inv_q),
      .count_index_error_inv_q        (count_index_error_inv_q),
      .count_config_error_inv_q       (count_config_error_inv_q),
      .count_toggle_error_q           (count_toggle_error_q),
      .count_toggle_error_inv_q       (count_toggle_error_inv_q),
      .count_train_error_q            (count_train_error_q),
      .count_train_error_inv_q        (count_train_error_inv_q),
      .count_stream_parity_error_q    (count_stream_parity_error_q),
      .count_stream_parity_error_inv_q(count_stream_parity_error_inv_q),
      .count_stream_length_error_q    (count_stream_length_error_q),
      .count_stream_length_error_inv_q(count_stream_length_error_inv_q),
      .count_flush_seen_q             (count_flush_seen_q),
      .count_retry_wait_q             (count_retry_wait_q),
      .count_retry_pending_q          (count_retry_pending_q),
      .count_tp_commit_edge           (count_tp_commit_edge)
  );

  // Causes from the checks
  always_comb begin
    check_cause                          = '0;
    check_cause[CAUSE_TIMEOUT_QCH]       = watchdog_qch_expired_q;
    check_cause[CAUSE_TIMEOUT_OTP]       = watchdog_otp_expired_q;
    check_cause[CAUSE_TIMEOUT_ACK]       = watchdog_ack_expired_q;
    check_cause[CAUSE_TIMEOUT_PROGRESS]  = watchdog_progress_expired_q;
    check_cause[CAUSE_OTP_UNCORRECTABLE] = health_otp_uncorrectable_q;
    check_cause[CAUSE_OTP_HEADER]        = health_otp_bad_header_q;
    check_cause[CAUSE_RECORD_INDEX]      = health_record_index_error_q | count_index_error_q;
    check_cause[CAUSE_ONEHOT]            = health_onehot_error_q;
    check_cause[CAUSE_PRPG_PARITY]       = health_prpg_parity_error_q;
    check_cause[CAUSE_MISR_PARITY]       = health_misr_parity_error_q;
    check_cause[CAUSE_COUNT]             = count_error_q | count_train_error_q;
    check_cause[CAUSE_CONFIG_PAIR]       = count_config_error_q | count_toggle_error_q;
    check_cause[CAUSE_CLKB_PHASE]        = health_phase_error_q;
    check_cause[CAUSE_TEST_POINT]        = health_test_point_error_q;
    check_cause[CAUSE_RUN_STATUS]        = health_run_status_error_q;
    check_cause[CAUSE_RUN_RECORD]        = shadow_record_error_q | health_idle_error_q;
    check_cause[CAUSE_STREAM_PARITY]     = count_stream_parity_error_q;
    check_cause[CAUSE_STREAM_LENGTH]     = count_stream_length_error_q;
  end

  // Complemented copies, low for a cause
  // Causes 10, 14, 15 and 21 have two checks each, so their copies are the
  // AND of both complements.
  always_comb begin
    check_cause_inv = '1;
    check_cause_inv[CAUSE_TIMEOUT_QCH] = watchdog_qch_expired_inv_q;
    check_cause_inv[CAUSE_TIMEOUT_OTP] = watchdog_otp_expired_inv_q;
    check_cause_inv[CAUSE_TIMEOUT_ACK] = watchdog_ack_expired_inv_q;
    check_cause_inv[CAUSE_TIMEOUT_PROGRESS] = watchdog_progress_expired_inv_q;
    check_cause_inv[CAUSE_OTP_UNCORRECTABLE] = health_otp_uncorrectable_inv_q;
    check_cause_inv[CAUSE_OTP_HEADER] = health_otp_bad_header_inv_q;
    check_cause_inv[CAUSE_RECORD_INDEX] = health_record_index_error_inv_q & count_index_error_inv_q;
    check_cause_inv[CAUSE_ONEHOT] = health_onehot_error_inv_q;
    check_cause_inv[CAUSE_PRPG_PARITY] = health_prpg_parity_error_inv_q;
    check_cause_inv[CAUSE_MISR_PARITY] = health_misr_parity_error_inv_q;
    check_cause_inv[CAUSE_COUNT] = count_error_inv_q & count_train_error_inv_q;
    check_cause_inv[CAUSE_CONFIG_PAIR] = count_config_error_inv_q & count_toggle_error_inv_q;
    check_cause_inv[CAUSE_CLKB_PHASE] = health_phase_error_inv_q;
    check_cause_inv[CAUSE_TEST_POINT] = health_test_point_error_inv_q;
    check_cause_inv[CAUSE_RUN_STATUS] = health_run_status_error_inv_q;
    check_cause_inv[CAUSE_RUN_RECORD] = shadow_record_error_inv_q & health_idle_error_inv_q;
    check_cause_inv[CAUSE_STREAM_PARITY] = count_stream_parity_error_inv_q;
    check_cause_inv[CAUSE_STREAM_LENGTH] = count_stream_length_error_inv_q;
  end

  // Safe state
  // Once the backstop has forced the safe state, we hold it as a count fault
  // (cause 14) in both check copies, end the run for the log and refuse
  // LOG_CLEAR, so RESULT, CAUSE and the error pair keep explaining the clamped
  // partition until rst_n and START stays refused. LOG_CLEAR is refused while
  // the backstop counts as well, because a START after it would restart the
  // run history that the count depends on.
  logic [CAUSE_W-1:0] check_safe_cause;
  logic [CAUSE_W-1:0] check_safe_cause_inv;
  logic               backstop_armed;
  cmd_t               access_log_cmd;

  assign check_safe_cause = check_cause | (CAUSE_W'(guard_isol_force.force_safe) << CAUSE_COUNT);
  assign check_safe_cause_inv = check_cause_inv
                              & ~(CAUSE_W'(guard_isol_force.force_safe) << CAUSE_COUNT);

  always_comb begin
    access_log_cmd = access_unit_cmd;
    access_log_cmd.log_clear = access_unit_cmd.log_clear & !guard_isol_force.force_safe
                             & !backstop_armed;
  end

  uvl_guard_log u_log (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .access_unit_cfg       (access_unit_cfg),
      .access_guard_cfg_inv  (access_guard_cfg_inv),
      .access_unit_cmd       (access_log_cmd),
      .seq_guard_events      (seq_guard_events),
      .isol_guard_status     (isol_guard_status),
      .isol_guard_state      (isol_guard_state),
      .check_cause           (check_safe_cause),
      .check_cause_inv       (check_safe_cause_inv),
      .compare_valid_q2      (compare_valid_q2),
      .compare_interval_q2   (compare_interval_q2),
      .compare_rail_a_pass_q2(compare_rail_a_pass_q2),
      .compare_rail_b_fail_q2(compare_rail_b_fail_q2),
      .compare_diag_q2       (compare_diag_q2),
      .compare_no_table_q2   (compare_no_table_q2),
      .compare_signature_q1  (compare_signature_q1),
      .count_flush_seen_q    (count_flush_seen_q),
      .count_retry_wait_q    (count_retry_wait_q),
      .count_retry_pending_q (count_retry_pending_q),
      .shadow_compare_fail   (shadow_compare_fail),
      .shadow_cause_inv_q    (shadow_cause_inv_q),
      .shadow_split_q        (shadow_split_q),
      .shadow_record_inv_q   (shadow_record_inv_q),
      .shadow_result_low     (shadow_result_low),
      .shadow_exit_inv_q     (shadow_exit_inv_q),
      .backstop_log_safe     (guard_isol_force.force_safe),
      .backstop_run_lock_q   (backstop_run_lock_q),
      .health_idle_error_q   (health_idle_error_q),
      .log_run_start         (log_run_start),
      .log_in_run            (log_in_run),
      .log_run_end           (log_run_end),
      .log_run_stale         (log_run_stale),
      .log_exit_run_q        (log_exit_run_q),
      .log_stop_q            (log_stop_q),
      .log_retry_q           (log_retry_q),
      .log_retry_interval_q  (log_retry_interval_q),
      .log_qch_timeout_q     (log_qch_timeout_q),
      .log_cause_new         (log_cause_new),
      .log_cause_q           (log_cause_q),
      .log_mode_bist         (log_mode_bist),
      .log_record_q          (log_record_q),
      .log_result_class      (log_result_class),
      .guard_seq_ctrl        (guard_seq_ctrl),
      .guard_diag_ctrl       (guard_diag_ctrl),
      .guard_access_log      (guard_access_log),
      .safe_err_p            (safe_err_p),
      .safe_err_n            (safe_err_n)
  );

  uvl_guard_shadow u_shadow (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .access_guard_cfg_inv     (access_guard_cfg_inv),
      .access_unit_cmd          (access_log_cmd),
      .misr_guard_sig           (misr_guard_sig),
      .seq_guard_events         (seq_guard_events),
      .compare_rail_b_fail_q2   (compare_rail_b_fail_q2),
      .check_cause_inv          (check_safe_cause_inv),
      .check_cause              (check_safe_cause),
      .compare_valid_q1         (compare_valid_q1),
      .compare_valid_q2         (compare_valid_q2),
      .log_cause_new            (log_cause_new),
      .log_cause_q              (log_cause_q),
      .log_mode_bist            (log_mode_bist),
      .log_run_stale            (log_run_stale),
      .backstop_log_safe        (guard_isol_force.force_safe),
      .log_record_q             (log_record_q),
      .log_result_class         (log_result_class),
      .health_idle_error_inv_q  (health_idle_error_inv_q),
      .shadow_compare_fail      (shadow_compare_fail),
      .shadow_cause_inv_q       (shadow_cause_inv_q),
      .shadow_split_q           (shadow_split_q),
      .shadow_record_inv_q      (shadow_record_inv_q),
      .shadow_result_low        (shadow_result_low),
      .shadow_record_error_q    (shadow_record_error_q),
      .shadow_record_error_inv_q(shadow_record_error_inv_q),
      .shadow_exit_inv_q        (shadow_exit_inv_q)
  );

  uvl_guard_backstop u_backstop (
      .clk                (clk),
      .rst_n              (rst_n),
      .isol_guard_status  (isol_guard_status),
      .isol_guard_state   (isol_guard_state),
      .log_run_start      (log_run_start),
      .log_in_run         (log_in_run),
      .log_run_end        (log_run_end),
      .log_exit_run_q     (log_exit_run_q),
      .log_qch_timeout_q  (log_qch_timeout_q),
      .backstop_armed     (backstop_armed),
      .backstop_run_lock_q(backstop_run_lock_q),
      .guard_isol_force   (guard_isol_force)
  );

endmodule
