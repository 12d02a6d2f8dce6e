// Guard log cover points
module uvl_cover_guard
  import uvl_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    // Only a few fields of each bundle are read
    /* verilator lint_off UNUSEDSIGNAL */
    input isol_guard_t               isol_guard_status,
    input log_t                      guard_access_log,
    input seq_guard_t                seq_guard_events,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      log_clear,
    input logic        [CAUSE_W-1:0] check_cause,
    input logic                      log_compare,
    input logic                      log_mismatch,
    input logic                      log_final_fail,
    input logic                      log_rails_fault,
    input logic        [RETRY_W-1:0] log_retries_used,
    input logic        [CAUSE_W-1:0] log_cause_new,
    input logic                      log_running_q,
    input logic                      log_rerun_q,
    input logic                      log_abort_taken,
    input result_e                   log_result,
    // Only bit 3 of the class is read
    /* verilator lint_off UNUSEDSIGNAL */
    input result_e                   log_result_class,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      log_record_q,
    input logic                      shadow_record_inv_q,
    input logic                      backstop_log_safe
);

  // Run results
  c_result_pass :
  cover property (@(posedge clk) disable iff (!rst_n) log_result == RESULT_PASS);
  c_result_intermittent :
  cover property (@(posedge clk) disable iff (!rst_n) log_result == RESULT_INTERMITTENT);
  c_result_fail :
  cover property (@(posedge clk) disable iff (!rst_n) log_result == RESULT_FAIL);
  c_result_bist_fault :
  cover property (@(posedge clk) disable iff (!rst_n) log_result == RESULT_BIST_FAULT);
  c_result_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) log_result == RESULT_ABORTED);
  c_result_complete :
  cover property (@(posedge clk) disable iff (!rst_n) log_result == RESULT_COMPLETE);

  // Interval classes as they are written
  logic retried;
  assign retried = log_retries_used != '0;

  c_class_pass :
  cover property (@(posedge clk) disable iff (!rst_n) log_compare && !log_mismatch && !retried);
  c_class_bist_fault :
  cover property (@(posedge clk) disable iff (!rst_n) log_compare && log_rails_fault);
  c_retry_order :
  cover property (@(posedge clk) disable iff (!rst_n) log_mismatch && !log_final_fail);
  c_retry_pass :
  cover property (@(posedge clk) disable iff (!rst_n) log_compare && !log_mismatch && retried);
  c_retry_fail :
  cover property (@(posedge clk) disable iff (!rst_n) log_final_fail && retried);
  c_fail_no_retry :
  cover property (@(posedge clk) disable iff (!rst_n) log_final_fail && !retried);

  // Each cause bit
  c_cause_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_MISMATCH]);
  c_cause_abort :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_ABORT]);
  c_cause_qdeny :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_QDENY]);
  c_cause_droop :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_DROOP]);
  c_cause_timeout_qch :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_TIMEOUT_QCH]);
  c_cause_timeout_otp :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_TIMEOUT_OTP]);
  c_cause_timeout_ack :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_TIMEOUT_ACK]);
  c_cause_timeout_progress :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_TIMEOUT_PROGRESS]);
  c_cause_otp_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_OTP_UNCORRECTABLE]);
  c_cause_otp_header :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_OTP_HEADER]);
  c_cause_record_index :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_RECORD_INDEX]);
  c_cause_onehot :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_ONEHOT]);
  c_cause_prpg_parity :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_PRPG_PARITY]);
  c_cause_misr_parity :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_MISR_PARITY]);
  c_cause_count :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_COUNT]);
  c_cause_config_pair :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_CONFIG_PAIR]);
  c_cause_rails :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_RAILS]);
  c_cause_clkb_phase :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_CLKB_PHASE]);
  c_cause_abort_early :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_ABORT_EARLY]);
  c_cause_test_point :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_TEST_POINT]);
  c_cause_run_status :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_RUN_STATUS]);
  c_cause_run_record :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_RUN_RECORD]);

  c_cause_stream_parity :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_STREAM_PARITY]);
  c_cause_stream_length :
  cover property (@(posedge clk) disable iff (!rst_n) log_cause_new[CAUSE_STREAM_LENGTH]);

  // Stream waits: one in a run, one that a progress timeout ends with no
  // read outstanding, one that an OTP timeout ends, and a clear while a
  // stream check holds its cause
  c_stream_wait :
  cover property (@(posedge clk) disable iff (!rst_n) log_running_q && seq_guard_events.stream_wait);
  c_stream_wait_progress_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_guard_events.stream_wait && log_cause_new[CAUSE_TIMEOUT_PROGRESS]);
  c_stream_wait_otp_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_guard_events.stream_wait && log_cause_new[CAUSE_TIMEOUT_OTP]);
  c_clear_with_stream_cause :
  cover property (@(posedge clk) disable iff (!rst_n)
      log_clear && (check_cause[CAUSE_STREAM_PARITY] || check_cause[CAUSE_STREAM_LENGTH]));

  // A class that would read good without both forms of the run record, and a
  // clear while cause 21 holds
  c_good_class_without_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      log_result_class[3] && !(log_record_q && !shadow_record_inv_q));
  c_clear_with_run_record :
  cover property (@(posedge clk) disable iff (!rst_n) log_clear && check_cause[CAUSE_RUN_RECORD]);

  // The guard's run lock after RESULT has left running, in the backstop's
  // count and in the safe state
  c_run_lock_counting :
  cover property (@(posedge clk) disable iff (!rst_n)
      guard_access_log.run_lock && log_result != RESULT_RUNNING && !backstop_log_safe);
  c_run_lock_safe :
  cover property (@(posedge clk) disable iff (!rst_n)
      guard_access_log.run_lock && log_result != RESULT_RUNNING && backstop_log_safe);

  // A BIST fault with no run active
  localparam logic [CAUSE_W-1:0] RunOnlyCauses = CAUSE_W'(
      (1 << CAUSE_MISMATCH) | (1 << CAUSE_ABORT) | (1 << CAUSE_QDENY) | (1 << CAUSE_DROOP)
      | (1 << CAUSE_ABORT_EARLY));

  c_fault_outside_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      !log_running_q && ((log_cause_new & ~RunOnlyCauses) != '0));

  // LOG_CLEAR while a check holds its cause, and the safe state after a START
  c_clear_with_held_cause :
  cover property (@(posedge clk) disable iff (!rst_n) log_clear && (check_cause != '0));
  c_safe_hold :
  cover property (@(posedge clk) disable iff (!rst_n) guard_access_log.safe_hold);

  // Stops during a diagnostic re-run
  c_rerun_abort :
  cover property (@(posedge clk) disable iff (!rst_n) log_rerun_q && log_abort_taken);
  c_rerun_droop :
  cover property (@(posedge clk) disable iff (!rst_n) log_rerun_q && isol_guard_status.pause);
  c_rerun_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      log_rerun_q && log_cause_new[CAUSE_OTP_UNCORRECTABLE]);

endmodule
