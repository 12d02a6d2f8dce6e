// Retry policy, diagnostic re-runs, classification, sticky log and the
// dual-rail error
//
// The two compare rails feed two separately built class paths, each in its
// own rail module, and rail B takes its inputs from the second copy in
// uvl_guard_shadow. Paths that disagree, error flops that stop being
// complementary or copies that split are a rails fault, so a stuck node turns
// a mismatch or a BIST fault into a BIST fault and never into a pass. A cause
// in a run holds exit_run to the run's end, and a final fail with DIAG_EN is
// re-run once through the retry order with its compares ignored. RESULT shows
// a pass, intermittent or complete code only while both forms of the run
// record are set, our own here and the complemented one in uvl_guard_shadow.
module uvl_guard_log
  import uvl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t        access_unit_cfg,
    input cfg_len_t    access_guard_cfg_inv,
    input cmd_t        access_unit_cmd,
    input seq_guard_t  seq_guard_events,
    input isol_guard_t isol_guard_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input isol_state_e isol_guard_state,

    // Causes found by the other checks, and their complemented copies
    input logic [CAUSE_W-1:0] check_cause,
    input logic [CAUSE_W-1:0] check_cause_inv,

    // Compare rails
    input logic                  compare_valid_q2,
    input logic [INTERVAL_W-1:0] compare_interval_q2,
    input logic                  compare_rail_a_pass_q2,
    input logic                  compare_rail_b_fail_q2,
    input logic                  compare_diag_q2,
    input logic                  compare_no_table_q2,
    input logic [    MISR_W-1:0] compare_signature_q1,
    input logic                  count_flush_seen_q,
    input logic                  count_retry_wait_q,
    input logic                  count_retry_pending_q,

    // Second copy of the cause path
    input logic               shadow_compare_fail,
    input logic [CAUSE_W-1:0] shadow_cause_inv_q,
    input logic               shadow_split_q,
    input logic               shadow_record_inv_q,
    input logic [        2:0] shadow_result_low,
    input logic               shadow_exit_inv_q,
    input logic               backstop_log_safe,
    input logic               backstop_run_lock_q,
    input logic               health_idle_error_q,

    // Run state for the counts and the backstop
    output logic                     log_run_start,
    output logic                     log_in_run,
    output logic                     log_run_end,
    output logic                     log_run_stale,
    output logic                     log_exit_run_q,
    output logic                     log_stop_q,
    output logic                     log_retry_q,
    output logic    [INTERVAL_W-1:0] log_retry_interval_q,
    output logic                     log_qch_timeout_q,
    output logic    [   CAUSE_W-1:0] log_cause_new,
    output logic    [   CAUSE_W-1:0] log_cause_q,
    output logic                     log_mode_bist,
    output logic                     log_record_q,
    output result_e                  log_result_class,

    output guard_seq_t  guard_seq_ctrl,
    output guard_diag_t guard_diag_ctrl,
    output log_t        guard_access_log,
    output logic        safe_err_p,
    output logic        safe_err_n
);

  localparam logic [CAUSE_W-1:0] CAUSE_ABORTED_MASK = CAUSE_W'(
      (1 << CAUSE_ABORT) | (1 << CAUSE_QDENY) | (1 << CAUSE_DROOP) | (1 << CAUSE_ABORT_EARLY));
  localparam logic [CAUSE_W-1:0] CAUSE_MISMATCH_MASK = CAUSE_W'(1 << CAUSE_MISMATCH);
  localparam logic [CAUSE_W-1:0] CAUSE_BIST_MASK = ~(CAUSE_ABORTED_MASK | CAUSE_MISMATCH_MASK);
  localparam int unsigned RELEASE_W = $clog2(GUARD_RELEASE_CYCLES + 1);
  localparam logic [RELEASE_W-1:0] RELEASE_LAST = RELEASE_W'(GUARD_RELEASE_CYCLES);

  // Run tracking
  logic                                         log_running_q;
  logic                                         log_run_seen_q;
  logic                                         log_ending_q;
  logic                                         log_run_active_q;
  logic                                         log_all_accepted_q;
  logic                                         log_accepted_seen_q;
  logic                                         log_denied_q;
  logic                                         log_droop_abort_q;
  mode_e                                        log_mode_q;
  logic                                         log_isol_busy_seen_q;
  logic    [        RELEASE_W-1:0]              log_release_count_q;
  logic                                         log_isol_finished;
  logic                                         log_started_q;

  // Local causes
  logic                                         log_abort_taken;
  logic                                         log_abort_exit;
  logic                                         log_abort_active;
  logic                                         log_abort_deferred_q;
  logic                                         log_abort_pending_q;
  logic                                         log_abort_late;
  logic                                         log_abort_early;
  logic                                         log_classes_complete;
  logic                                         log_classes_missing;
  logic                                         log_rails_fault;
  logic                                         log_rails_split;
  logic                                         log_mismatch;
  logic                                         log_result_unexplained;
  logic                                         log_exit_cause;

  // Class paths
  logic                                         path_a_fail;
  logic                                         path_b_fail;
  logic                                         path_a_compare_fail;
  logic                                         log_compare_seen;
  logic                                         log_retry_flow;
  logic                                         log_compare;

  // Retry policy
  logic    [          RETRY_W-1:0]              log_retries_used;
  logic                                         log_retry_allowed;
  logic                                         log_final_fail;

  // Diagnostic re-run
  logic                                         log_diag_order;
  logic                                         log_diag_no_table;
  logic                                         log_rerun_q;
  logic                                         log_rerun_end;
  logic                                         log_retry_diag_q;

  // Sticky log
  logic                                         log_clear;
  logic                                         log_clear_stuck_q;
  logic    [          CAUSE_W-1:0]              log_cause_view;
  result_e [NUM_INTERVALS_MAX-1:0]              log_class_q;
  logic    [NUM_INTERVALS_MAX-1:0][RETRY_W-1:0] log_retries_q;
  logic    [           MISR_W-1:0]              log_signature_q;
  logic                                         log_logged_q;
  logic                                         log_any_fail_q;
  logic                                         log_any_intermittent_q;
  logic                                         log_err_p_q;
  logic                                         log_err_n_q;
  logic                                         log_record_start_q;
  logic                                         log_record_both;
  logic                                         log_result_good;
  logic                                         log_running_lock;
  result_e                                      log_result;

  // Registered status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_run_active_q   <= 1'b0;
      log_all_accepted_q <= 1'b0;
      log_denied_q       <= 1'b0;
      log_droop_abort_q  <= 1'b0;
    end else begin
      log_run_active_q   <= seq_guard_events.run_active;
      log_all_accepted_q <= isol_guard_status.all_accepted;
      log_denied_q       <= isol_guard_status.denied;
      log_droop_abort_q  <= isol_guard_status.droop_abort;
    end
  end

  // Run tracking
  // The run ends one cycle after run_active is seen low, which gives the end
  // of run count check time to reach the cause register before RESULT leaves
  // the running code.
  assign log_run_start = access_unit_cmd.start;
  assign log_in_run = log_running_q & !log_ending_q;
  // A sequencer that never reports its run active ends the run at the progress
  // timeout, and the backstop's safe state ends it as well, so RESULT and the
  // run lock cannot stay at running until rst_n.
  assign log_run_end   = log_in_run & ((log_run_seen_q & !log_run_active_q)
                                     | (!log_run_seen_q & check_cause[CAUSE_TIMEOUT_PROGRESS])
                                     | log_run_stale | backstop_log_safe);

  // Run left active after the isolation unit has finished
  // A healthy sequencer drops run_active within a few cycles of the isolation
  // unit reaching its exit-done or cancel-done state. One whose state is
  // broken can keep it high for ever, after a handoff that has already
  // released the partition, and the isolation unit then waits in the done
  // state. The run ends for the log GUARD_RELEASE_CYCLES later, with cause 14.
  assign log_isol_finished = !isol_guard_status.busy
                           | (isol_guard_state == ISOL_EXIT_DONE)
                           | (isol_guard_state == ISOL_CANCEL_DONE);
  assign log_run_stale = log_in_run & (log_release_count_q == RELEASE_LAST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_isol_busy_seen_q <= 1'b0;
      log_release_count_q  <= '0;
    end else if (log_run_start) begin
      log_isol_busy_seen_q <= 1'b0;
      log_release_count_q  <= '0;
    end else begin
      if (log_in_run && isol_guard_status.busy) begin
        log_isol_busy_seen_q <= 1'b1;
      end
      if (!(log_in_run && log_isol_busy_seen_q && log_isol_finished && log_run_active_q)) begin
        log_release_count_q <= '0;
      end else if (log_release_count_q != RELEASE_LAST) begin
        log_release_count_q <= log_release_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_running_q  <= 1'b0;
      log_run_seen_q <= 1'b0;
      log_ending_q   <= 1'b0;
    end else if (log_run_start) begin
      log_running_q  <= 1'b1;
      log_run_seen_q <= 1'b0;
      log_ending_q   <= 1'b0;
    end else if (log_ending_q) begin
      log_running_q  <= 1'b0;
      log_run_seen_q <= 1'b0;
      log_ending_q   <= 1'b0;
    end else begin
      if (log_running_q && log_run_active_q) begin
        log_run_seen_q <= 1'b1;
      end
      if (log_run_end) begin
        log_ending_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_accepted_seen_q <= 1'b0;
      log_mode_q          <= MODE_BIST;
    end else if (log_run_start) begin
      log_accepted_seen_q <= 1'b0;
      log_mode_q          <= access_unit_cfg.len.mode;
    end else if (log_in_run && log_all_accepted_q) begin
      log_accepted_seen_q <= 1'b1;
    end
  end

  assign log_mode_bist = log_mode_q == MODE_BIST;

  // Any START since rst_n
  // The safe state never ends its exit, so STATUS keeps showing the run in it
  // even when a broken sequencer has dropped run_active and the entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_started_q <= 1'b0;
    end else if (log_run_start) begin
      log_started_q <= 1'b1;
    end
  end

  // Class paths
  // The compares of a diagnostic re-run are seen only to end the re-run. A
  // manufacturing run compares nothing, so a signature that arrives anyway
  // leaves the class, SIG and retry logs alone and orders no retry. From a
  // retry order to the retry's first record commit, compares come from the
  // abandoned windows, which the retry replays, so they are not seen.
  assign log_retry_flow = log_retry_q | count_retry_wait_q | count_retry_pending_q;
  assign log_compare_seen = compare_valid_q2 & log_in_run & (log_mode_q == MODE_BIST)
                          & !log_retry_flow;
  assign log_compare = log_compare_seen & !compare_diag_q2 & !log_rerun_q;
  assign path_a_fail = !compare_rail_a_pass_q2;
  assign path_b_fail = compare_rail_b_fail_q2;
  assign log_rails_fault = log_compare & (path_a_fail ^ path_b_fail);
  assign log_mismatch = log_compare & path_a_fail & path_b_fail;

  // Retry policy
  assign log_retries_used = log_retries_q[compare_interval_q2];
  assign log_retry_allowed = (log_retries_used < access_unit_cfg.retry_limit)
                           & !log_exit_run_q & !log_stop_q;
  assign log_final_fail = log_mismatch & !log_retry_allowed;

  // Diagnostic re-run of a final fail
  // The re-run goes out as a retry with retry_diag set and ends at its first
  // compare after the sequencer has started it, the one of its last pattern.
  assign log_diag_order = log_final_fail & access_unit_cfg.diag_enable & !compare_no_table_q2
                        & !log_exit_run_q & !log_stop_q;
  assign log_diag_no_table = log_final_fail & access_unit_cfg.diag_enable & compare_no_table_q2;
  assign log_rerun_end = log_compare_seen & log_rerun_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_rerun_q <= 1'b0;
    end else if (log_run_start || !log_in_run || log_rerun_end) begin
      log_rerun_q <= 1'b0;
    end else if (log_diag_order) begin
      log_rerun_q <= 1'b1;
    end
  end

  assign guard_diag_ctrl.no_table = log_diag_no_table & log_in_run;
  assign guard_diag_ctrl.interval = compare_interval_q2;
  assign guard_diag_ctrl.exit_run = log_exit_run_q;

  // Aborts are ignored once the exit has begun
  // An abort after the flush is kept aside and only taken if a retry of the
  // last interval reopens the windows.
  // A retry is in flight from our order until the sequencer starts it, and
  // the count checks keep their flush flag set until then.
  assign log_abort_exit = (count_flush_seen_q | seq_guard_events.flush_done)
                        & !log_retry_q & !count_retry_wait_q;
  assign log_abort_active = log_in_run & !log_exit_run_q & !log_stop_q;
  assign log_abort_taken  = log_abort_active
                          & ((access_unit_cmd.abort & !log_abort_exit)
                             | (log_abort_deferred_q & (log_retry_q | count_retry_wait_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_abort_deferred_q <= 1'b0;
    end else if (log_run_start || log_abort_taken) begin
      log_abort_deferred_q <= 1'b0;
    end else if (access_unit_cmd.abort && log_abort_active && log_abort_exit) begin
      log_abort_deferred_q <= 1'b1;
    end
  end

  // Abort cause by outcome
  // An abort that meets the last accept in the synchronizers can still end in
  // either a quiesce cancel or the exit, so until every port is known to have
  // accepted the cause waits for the isolation unit to take one of the two.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_abort_pending_q <= 1'b0;
    end else if (log_run_start || log_abort_early || log_abort_late) begin
      log_abort_pending_q <= 1'b0;
    end else if (log_abort_taken && !log_accepted_seen_q) begin
      log_abort_pending_q <= 1'b1;
    end
  end

  assign log_abort_late  = (log_abort_taken & log_accepted_seen_q)
                         | (log_abort_pending_q
                            & (isol_guard_status.handoff_request | log_run_end));
  assign log_abort_early = log_abort_pending_q & isol_guard_status.cancelled
                         & !isol_guard_status.handoff_request;

  // New causes
  always_comb begin
    log_cause_new = check_cause & CAUSE_BIST_MASK;
    log_cause_new[CAUSE_MISMATCH] = log_mismatch;
    log_cause_new[CAUSE_RAILS]       = check_cause[CAUSE_RAILS] | log_rails_fault | log_rails_split
                                     | shadow_split_q | log_clear_stuck_q | log_result_unexplained;
    log_cause_new[CAUSE_COUNT] = check_cause[CAUSE_COUNT] | log_classes_missing | log_run_stale;
    log_cause_new[CAUSE_ABORT] = log_abort_late;
    log_cause_new[CAUSE_ABORT_EARLY] = log_abort_early;
    log_cause_new[CAUSE_QDENY] = log_denied_q & log_in_run;
    log_cause_new[CAUSE_DROOP] = log_droop_abort_q & log_in_run;
  end

  assign log_exit_cause      = (|(log_cause_new & ~CAUSE_MISMATCH_MASK)) | log_abort_taken;

  // Error rails
  // Rail A takes its compare fail from the log's class path, rail B from the
  // second copy, which counts on its own compare valid and mode.
  assign path_a_compare_fail = log_compare & path_a_fail;

  uvl_guard_rail #(
      .INVERTED(1'b0)
  ) u_rail_a (
      .clk                  (clk),
      .rst_n                (rst_n),
      .log_rail_cause       (log_cause_new),
      .check_rail_cause     (check_cause),
      .log_rail_abort       (log_abort_taken),
      .log_rail_compare_fail(path_a_compare_fail),
      .log_rail_clear       (access_unit_cmd.log_clear),
      .rail_error_q         (log_err_p_q)
  );

  uvl_guard_rail #(
      .INVERTED(1'b1)
  ) u_rail_b (
      .clk                  (clk),
      .rst_n                (rst_n),
      .log_rail_cause       (log_cause_new),
      .check_rail_cause     (check_cause_inv),
      .log_rail_abort       (log_abort_taken),
      .log_rail_compare_fail(shadow_compare_fail),
      .log_rail_clear       (access_unit_cmd.log_clear),
      .rail_error_q         (log_err_n_q)
  );

  // Both error flops load at the same edge, so a pair that is not
  // complementary means one rail lost or invented a cause.
  assign log_rails_split = log_err_p_q == log_err_n_q;

  assign safe_err_p      = log_err_p_q;
  assign safe_err_n      = log_err_n_q;

  // Run control to the sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_exit_run_q    <= 1'b0;
      log_qch_timeout_q <= 1'b0;
      log_stop_q        <= 1'b0;
      log_retry_q       <= 1'b0;
    end else if (log_run_start || !log_in_run) begin
      log_exit_run_q    <= 1'b0;
      log_qch_timeout_q <= 1'b0;
      log_stop_q        <= 1'b0;
      log_retry_q       <= 1'b0;
    end else begin
      log_exit_run_q <= log_exit_run_q | log_exit_cause;
      log_qch_timeout_q <= log_qch_timeout_q | log_cause_new[CAUSE_TIMEOUT_QCH];
      log_stop_q        <= log_stop_q
                         | (access_unit_cfg.stop_on_fail
                            & ((log_final_fail & !log_diag_order) | log_rerun_end));
      log_retry_q <= (log_mismatch & log_retry_allowed) | log_diag_order;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_retry_interval_q <= '0;
      log_retry_diag_q     <= 1'b0;
    end else if ((log_mismatch && log_retry_allowed) || log_diag_order) begin
      log_retry_interval_q <= compare_interval_q2;
      log_retry_diag_q     <= log_diag_order;
    end
  end

  assign guard_seq_ctrl.exit_run       = log_exit_run_q | !shadow_exit_inv_q;
  assign guard_seq_ctrl.retry          = log_retry_q;
  assign guard_seq_ctrl.retry_diag     = log_retry_q & log_retry_diag_q;
  assign guard_seq_ctrl.retry_interval = log_retry_interval_q;
  assign guard_seq_ctrl.stop           = log_stop_q;
  assign guard_seq_ctrl.qch_timeout    = log_qch_timeout_q;

  // LOG_CLEAR of the log's own storage
  uvl_guard_clear u_clear (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_request(access_unit_cmd.log_clear),
      .clear_accept (log_clear),
      .clear_stuck_q(log_clear_stuck_q)
  );

  // Causes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_cause_q <= '0;
    end else if (log_clear) begin
      log_cause_q <= log_cause_new;
    end else begin
      log_cause_q <= log_cause_q | log_cause_new;
    end
  end

  // Interval classes, retries and the compared signature
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_class_q            <= '0;
      log_retries_q          <= '0;
      log_any_fail_q         <= 1'b0;
      log_any_intermittent_q <= 1'b0;
    end else if (log_clear) begin
      log_class_q            <= '0;
      log_retries_q          <= '0;
      log_any_fail_q         <= 1'b0;
      log_any_intermittent_q <= 1'b0;
    end else if (log_compare) begin
      if (log_rails_fault) begin
        log_class_q[compare_interval_q2] <= RESULT_BIST_FAULT;
      end else if (log_final_fail) begin
        log_class_q[compare_interval_q2] <= RESULT_FAIL;
        log_any_fail_q                   <= 1'b1;
      end else if (log_mismatch) begin
        log_retries_q[compare_interval_q2] <= log_retries_used + 1'b1;
      end else if (log_retries_used != '0) begin
        log_class_q[compare_interval_q2] <= RESULT_INTERMITTENT;
        log_any_intermittent_q           <= 1'b1;
      end else begin
        log_class_q[compare_interval_q2] <= RESULT_PASS;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_signature_q <= '0;
    end else if (log_clear) begin
      log_signature_q <= '0;
    end else if (log_compare) begin
      log_signature_q <= compare_signature_q1;
    end
  end

  // Classes of a finished run
  // A BIST run that ends with no cause and no fail must have classified every
  // interval as pass or intermittent. Otherwise a stuck compare valid, or a
  // stuck stop or exit flop, would end a run with nothing compared as a pass.
  always_comb begin
    log_classes_complete = 1'b1;
    for (int unsigned interval = 0; interval < NUM_INTERVALS_MAX; interval++) begin
      if ((INTERVAL_W'(interval) <= ~access_guard_cfg_inv.interval_last)
          && (log_class_q[interval] != RESULT_PASS)
          && (log_class_q[interval] != RESULT_INTERMITTENT)) begin
        log_classes_complete = 1'b0;
      end
    end
  end

  assign log_classes_missing = log_ending_q & (log_mode_q == MODE_BIST) & !log_any_fail_q
                             & ((log_cause_view & ~CAUSE_MISMATCH_MASK) == '0)
                             & !log_classes_complete;

  // A run that ends with neither a cause nor a fail nor an intermittent
  // interval must have a clear error pair and no mismatch. Otherwise a lost
  // class or fail flag would read as a pass while the pair shows the error.
  assign log_result_unexplained = log_ending_q & !log_any_fail_q & !log_any_intermittent_q
                                & (((log_cause_view | check_cause) & ~CAUSE_MISMATCH_MASK) == '0)
                                & (log_cause_view[CAUSE_MISMATCH] | log_err_p_q | !log_err_n_q);

  // A result is logged at the end of a run, or by a fault outside one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_logged_q <= 1'b0;
    end else if (log_ending_q || (!log_running_q && (log_cause_new != '0))) begin
      log_logged_q <= 1'b1;
    end else if (log_clear) begin
      log_logged_q <= 1'b0;
    end
  end

  // The two cause copies together, so a cause lost by one still reads
  assign log_cause_view = log_cause_q | ~shadow_cause_inv_q;

  // Run result, worst class first
  always_comb begin
    if (log_running_q) begin
      log_result_class = RESULT_RUNNING;
    end else if (!log_logged_q) begin
      log_result_class = RESULT_NONE;
    end else if ((log_cause_view & CAUSE_ABORTED_MASK) != '0) begin
      log_result_class = RESULT_ABORTED;
    end else if ((log_cause_view & CAUSE_BIST_MASK) != '0) begin
      log_result_class = RESULT_BIST_FAULT;
    end else if (log_any_fail_q) begin
      log_result_class = RESULT_FAIL;
    end else if (log_any_intermittent_q) begin
      log_result_class = RESULT_INTERMITTENT;
    end else if (log_mode_q == MODE_MFG) begin
      log_result_class = RESULT_COMPLETE;
    end else begin
      log_result_class = RESULT_PASS;
    end
  end

  // Run record, first form
  // The record is set at the edge at which RESULT leaves running, and only for
  // a run whose START this form has seen. The second form in uvl_guard_shadow
  // follows the run with flops of its own, so a stuck running or ending flop
  // here sets at most this form, and the two then disagree (cause 21).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_record_start_q <= 1'b0;
      log_record_q       <= 1'b0;
    end else if (log_run_start) begin
      log_record_start_q <= 1'b1;
      log_record_q       <= 1'b0;
    end else if (log_record_start_q && log_ending_q) begin
      log_record_start_q <= 1'b0;
      log_record_q       <= 1'b1;
    end else if (log_clear) begin
      log_record_q <= 1'b0;
    end
  end

  // Only bit 3 of the code is built here. A good code has bit 3 set and two
  // of bits [2:0], which uvl_guard_shadow gates with its own AND of the two
  // forms, so neither one stuck net of that gating nor one stuck result bit
  // towards the register file makes a good code from any other class.
  assign log_record_both                   = log_record_q && !shadow_record_inv_q;
  assign log_result_good                   = log_result_class[3] && log_record_both;
  assign log_result                        = result_e'({log_result_good, shadow_result_low});

  // Run lock of the register file, on our own flops
  // The backstop's term holds from the run end through the count and the safe
  // state. Our running flag repeats RESULT's running code ahead of the output
  // bits, so a stuck RESULT bit cannot open the lock in a run, and it stops
  // where the idle check has taken RESULT out of running.
  assign log_running_lock                  = log_running_q & !health_idle_error_q;

  assign guard_access_log.result           = log_result;
  assign guard_access_log.cause            = log_cause_view;
  assign guard_access_log.interval_class   = log_class_q;
  assign guard_access_log.interval_retries = log_retries_q;
  assign guard_access_log.signature        = log_signature_q;
  assign guard_access_log.error            = log_err_p_q | !log_err_n_q;
  assign guard_access_log.safe_hold        = backstop_log_safe & log_started_q;
  assign guard_access_log.run_lock         = backstop_run_lock_q | log_running_lock;

endmodule
