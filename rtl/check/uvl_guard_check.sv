// Guard invariants
module uvl_guard_check
  import uvl_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                         access_unit_cfg,
    input cmd_t                         access_unit_cmd,
    input seq_unload_t                  seq_unload_tag,
    input seq_guard_t                   seq_guard_events,
    input misr_guard_t                  misr_guard_sig,
    input seq_state_e                   seq_guard_state,
    input occ_state_e                   occ_guard_state,
    input isol_state_e                  isol_guard_state,
    input store_state_e                 store_guard_state,
    input guard_seq_t                   guard_seq_ctrl,
    input guard_isol_t                  guard_isol_force,
    input isol_guard_t                  isol_guard_status,
    input log_t                         guard_access_log,
    input record_head_t                 store_guard_record,
    input status_t                      seq_access_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [TP_GROUPS-1:0] access_unit_tp,
    input logic         [TP_GROUPS-1:0] tp_en,
    input logic                         tp_mode,
    input logic                         safe_err_p,
    input logic                         safe_err_n,
    input logic                         log_in_run,
    input logic         [  CAUSE_W-1:0] check_cause,
    input logic         [  CAUSE_W-1:0] check_cause_inv,
    input logic         [  CAUSE_W-1:0] log_cause_q,
    input logic         [  CAUSE_W-1:0] shadow_cause_inv_q,
    input logic                         shadow_split_q,
    input logic                         count_toggle_error_q,
    input logic                         count_toggle_error_inv_q,
    input logic                         count_train_error_q,
    input logic                         count_train_error_inv_q,
    input logic                         count_stream_parity_error_q,
    input logic                         count_stream_parity_error_inv_q,
    input logic                         count_stream_length_error_q,
    input logic                         count_stream_length_error_inv_q,
    input logic                         count_tp_commit_edge,
    input logic                         backstop_armed,
    input logic                         log_record_q,
    input result_e                      log_result_class,
    input logic                         shadow_record_inv_q,
    input logic                         shadow_record_error_q,
    input logic                         shadow_exit_inv_q,
    input logic                         health_idle_error_q
);

  logic states_onehot;
  logic expected_switch;
  logic compare_strobe;

  assign states_onehot = $onehot(
      seq_guard_state
  ) && $onehot(
      occ_guard_state
  ) && $onehot(
      isol_guard_state
  ) && $onehot(
      store_guard_state
  );
  assign expected_switch = seq_unload_tag.sample && seq_unload_tag.tag.unload_valid
                        && seq_unload_tag.tag.pattern_first && seq_unload_tag.tag.slot_first;
  assign compare_strobe = misr_guard_sig.sig_valid && misr_guard_sig.tag.pattern_last;

  // Dual-rail error
  // Both rail flops load in the same cycle from the same causes, so the pair
  // is complementary in every cycle unless one of the rails is broken. The
  // rails take the causes into their own flops, one cycle after the log.
  a_error_pair_complementary :
  assert property (@(posedge clk) disable iff (!rst_n) safe_err_p != safe_err_n);

  a_cause_sets_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_access_log.cause != '0 && !access_unit_cmd.log_clear
      |=> safe_err_p && !safe_err_n && guard_access_log.error);

  // A log that reads pass, complete or nothing has a clear error pair
  a_pass_without_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_access_log.result inside {RESULT_NONE, RESULT_PASS, RESULT_COMPLETE}
      |-> !safe_err_p && safe_err_n && !guard_access_log.error);

  // Second copy of the cause path
  // The check flops and the sticky causes are kept true and complemented,
  // and the copies never split in a healthy block.
  a_check_copies :
  assert property (@(posedge clk) disable iff (!rst_n) (check_cause ^ check_cause_inv) == '1);

  a_cause_copies :
  assert property (@(posedge clk) disable iff (!rst_n) (log_cause_q ^ shadow_cause_inv_q) == '1);

  a_copies_agree :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_split_q);

  // LOG_CLEAR
  // The register file never holds the command for more than three cycles in
  // a row. A fourth cycle is a stuck command, which the guard must log as the
  // rails cause with the error set, and not clear.
  logic [2:0] clear_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_run_q <= '0;
    end else if (!access_unit_cmd.log_clear) begin
      clear_run_q <= '0;
    end else if (clear_run_q != '1) begin
      clear_run_q <= clear_run_q + 1'b1;
    end
  end

  a_clear_run_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_unit_cmd.log_clear |-> clear_run_q < 3'(GUARD_CLEAR_RUN_MAX));

  // The log sees no LOG_CLEAR while the backstop counts or holds the safe
  // state, so a stuck command is counted only from where it reaches the log
  logic       clear_open;
  logic [2:0] clear_open_run_q;

  assign clear_open = access_unit_cmd.log_clear && !guard_isol_force.force_safe && !backstop_armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_open_run_q <= '0;
    end else if (!clear_open) begin
      clear_open_run_q <= '0;
    end else if (clear_open_run_q != '1) begin
      clear_open_run_q <= clear_open_run_q + 1'b1;
    end
  end

  a_stuck_clear_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_open && clear_open_run_q >= 3'(GUARD_CLEAR_RUN_MAX)
      |-> ##2 guard_access_log.cause[CAUSE_RAILS] && safe_err_p && !safe_err_n);

  // A LOG_CLEAR while the backstop counts or holds drops no cause and leaves
  // a final result
  a_clear_refused_backstop :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_unit_cmd.log_clear && (backstop_armed || guard_isol_force.force_safe)
      |=> ((guard_access_log.cause & $past(
      guard_access_log.cause
  )) == $past(
      guard_access_log.cause
  )) && (($past(
      guard_access_log.result
  ) == RESULT_NONE) || (guard_access_log.result != RESULT_NONE)));

  // A LOG_CLEAR loads the error from the causes of its own cycle, as it
  // loads CAUSE, so a check that holds its cause keeps the pair at (1, 0) in
  // every cycle, through the clear as well.
  a_clear_error_follows_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_unit_cmd.log_clear && clear_run_q < 3'(GUARD_CLEAR_RUN_MAX)
      |=> safe_err_p == (guard_access_log.cause != '0));

  a_held_cause_keeps_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_cause != '0 ##1 check_cause != '0 |=> safe_err_p && !safe_err_n);

  // The safe state keeps a final result, cause 14 and the error until rst_n
  a_safe_state_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_isol_force.force_safe
      |-> ##2 (guard_access_log.result inside {RESULT_BIST_FAULT, RESULT_ABORTED})
          && guard_access_log.cause[CAUSE_COUNT] && safe_err_p && !safe_err_n);

  // The run ends for the log at most GUARD_RELEASE_CYCLES after the isolation
  // unit has finished, whatever run_active does
  logic       busy_seen_q;
  logic [5:0] idle_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_seen_q   <= 1'b0;
      idle_active_q <= '0;
    end else if (access_unit_cmd.start) begin
      busy_seen_q   <= 1'b0;
      idle_active_q <= '0;
    end else begin
      busy_seen_q <= busy_seen_q | (log_in_run & isol_guard_status.busy);
      if (log_in_run && busy_seen_q
          && (!isol_guard_status.busy || isol_guard_state == ISOL_EXIT_DONE
              || isol_guard_state == ISOL_CANCEL_DONE)) begin
        idle_active_q <= idle_active_q + 1'b1;
      end else begin
        idle_active_q <= '0;
      end
    end
  end

  a_run_ends_after_isolation :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle_active_q <= 6'(GUARD_RELEASE_CYCLES + 3));

  // Retry orders of one run, at most 2^RETRY_W per interval
  localparam int unsigned RETRY_ORDERS_MAX = NUM_INTERVALS_MAX << RETRY_W;

  logic [7:0] retry_orders_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_orders_q <= '0;
    end else if (access_unit_cmd.start) begin
      retry_orders_q <= '0;
    end else if (guard_seq_ctrl.retry && retry_orders_q != '1) begin
      retry_orders_q <= retry_orders_q + 1'b1;
    end
  end

  // One retry in flight
  // Compares from the abandoned windows are ignored until the retry's first
  // record commit, so no second order can come from them.
  logic retry_open_q;
  logic retry_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_open_q    <= 1'b0;
      retry_started_q <= 1'b0;
    end else if (access_unit_cmd.start || !log_in_run) begin
      retry_open_q    <= 1'b0;
      retry_started_q <= 1'b0;
    end else if (guard_seq_ctrl.retry) begin
      retry_open_q    <= 1'b1;
      retry_started_q <= 1'b0;
    end else if (seq_guard_events.retry_start) begin
      retry_started_q <= 1'b1;
    end else if (retry_started_q && seq_guard_events.load_commit) begin
      retry_open_q    <= 1'b0;
      retry_started_q <= 1'b0;
    end
  end

  a_one_retry_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) guard_seq_ctrl.retry |-> !retry_open_q);

  a_retry_orders_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) retry_orders_q <= 8'(RETRY_ORDERS_MAX));

  // Retry and re-run orders of one interval, at most RETRY_LIMIT plus DIAG_EN
  logic [INTERVAL_W-1:0] order_interval_q;
  logic [           3:0] interval_orders_q;
  logic [           3:0] interval_orders;
  logic [           3:0] interval_orders_max;

  assign interval_orders = guard_seq_ctrl.retry_interval == order_interval_q ? interval_orders_q : '0;
  assign interval_orders_max = 4'(access_unit_cfg.retry_limit) + 4'(access_unit_cfg.diag_enable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_interval_q  <= '0;
      interval_orders_q <= '0;
    end else if (access_unit_cmd.start) begin
      order_interval_q  <= '0;
      interval_orders_q <= '0;
    end else if (guard_seq_ctrl.retry && interval_orders != '1) begin
      order_interval_q  <= guard_seq_ctrl.retry_interval;
      interval_orders_q <= interval_orders + 1'b1;
    end
  end

  a_interval_orders_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_seq_ctrl.retry |-> interval_orders < interval_orders_max);

  // One-hot states reach the log
  a_onehot_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      !states_onehot |-> ##3 guard_access_log.cause[CAUSE_ONEHOT]);

  // Exit bound
  // Once every port has accepted, or after a Q-channel timeout of the entry's
  // answer wait, an exit request reaches the reset handoff, by the isolation
  // unit or by the backstop, also when the run ends without its exit. The
  // answer wait runs from the first rise of qch_wait to its first fall. A
  // later timeout is a wake-up's, which a cancel only logs, and an earlier one
  // is the ready wait's, which ends the run with no request. exit_run follows
  // its cause within 4 cycles and rh_req follows force_safe by one, so 250
  // cycles here keeps the 256 of the specification.
  localparam int unsigned EXIT_BOUND = 250;

  logic       in_run_q;
  logic       accepted_seen_q;
  logic       handoff_seen_q;
  logic       exit_seen_q;
  logic       qch_seen_q;
  logic       qch_wait_q;
  logic       requested_q;
  logic       answered_q;
  logic       qch_answer;
  logic [8:0] exit_wait_q;

  assign qch_answer = guard_seq_ctrl.qch_timeout && !answered_q
                    && (requested_q || isol_guard_status.qch_wait);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_run_q        <= 1'b0;
      accepted_seen_q <= 1'b0;
      handoff_seen_q  <= 1'b0;
      exit_seen_q     <= 1'b0;
      qch_seen_q      <= 1'b0;
      qch_wait_q      <= 1'b0;
      requested_q     <= 1'b0;
      answered_q      <= 1'b0;
      exit_wait_q     <= '0;
    end else if (access_unit_cmd.start) begin
      in_run_q        <= 1'b0;
      accepted_seen_q <= 1'b0;
      handoff_seen_q  <= 1'b0;
      exit_seen_q     <= 1'b0;
      qch_seen_q      <= 1'b0;
      qch_wait_q      <= isol_guard_status.qch_wait;
      requested_q     <= 1'b0;
      answered_q      <= 1'b0;
      exit_wait_q     <= '0;
    end else begin
      qch_wait_q <= isol_guard_status.qch_wait;
      requested_q <= requested_q | isol_guard_status.qch_wait;
      answered_q <= answered_q | (qch_wait_q & !isol_guard_status.qch_wait);
      in_run_q <= log_in_run;
      accepted_seen_q <= accepted_seen_q | (log_in_run & isol_guard_status.all_accepted);
      handoff_seen_q  <= handoff_seen_q | isol_guard_status.handoff_request
                       | guard_isol_force.force_safe;
      exit_seen_q <= exit_seen_q | guard_seq_ctrl.exit_run | (in_run_q & !log_in_run);
      qch_seen_q <= qch_seen_q | qch_answer;
      if ((((exit_seen_q || guard_seq_ctrl.exit_run) && accepted_seen_q) || qch_seen_q
           || qch_answer) && !handoff_seen_q && (exit_wait_q != '1)) begin
        exit_wait_q <= exit_wait_q + 1'b1;
      end
    end
  end

  a_exit_reaches_handoff :
  assert property (@(posedge clk) disable iff (!rst_n) exit_wait_q < 9'(EXIT_BOUND));

  // The backstop clamps only a partition that its own run has quiesced:
  // every port of this run has accepted, or the entry's answer wait has
  // timed out, after which the exit holds every QREQn low. The isolation
  // checker's clamp invariant is off while the backstop holds, so this is
  // the check that the backstop never clamps a partition in functional use.
  logic run_quiesced_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_quiesced_q <= 1'b0;
    end else if (access_unit_cmd.start) begin
      run_quiesced_q <= 1'b0;
    end else if (isol_guard_status.all_accepted || qch_answer) begin
      run_quiesced_q <= 1'b1;
    end
  end

  // The cycle before the rise is the one that decides, and a START in it
  // belongs to the next run
  a_safe_only_when_quiesced :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      guard_isol_force.force_safe
  ) |-> $past(
      run_quiesced_q || isol_guard_status.all_accepted || qch_answer
  ));

  // Test-point word
  // Our own model of the word that tp_en may show: zero outside the windows
  // and the halt, the source at the guard's commit edge, and the last commit in
  // between. The edge is known only in the cycle after the port shows the
  // word, so the model runs one cycle behind the port. A commit edge that meets
  // an exit order takes no word, as the sequencer takes none once it has left
  // its window states.
  localparam seq_state_e TpStates = seq_state_e'(
      SEQ_SETTLE | SEQ_RECORD | SEQ_SHIFT | SEQ_CAPTURE | SEQ_DRAIN | SEQ_HALT);
  localparam seq_state_e TpCommitStates = seq_state_e'(
      SEQ_SETTLE | SEQ_RECORD | SEQ_SHIFT | SEQ_CAPTURE | SEQ_DRAIN);

  logic                 tp_window;
  logic [TP_GROUPS-1:0] tp_source;
  logic [TP_GROUPS-1:0] tp_en_prev_q;
  logic [TP_GROUPS-1:0] tp_source_q;
  logic                 tp_window_q;
  logic                 tp_commit_state_q;
  logic                 tp_safe_q;
  logic                 tp_commit;
  logic [TP_GROUPS-1:0] tp_model_q;
  logic [TP_GROUPS-1:0] tp_allowed;
  logic                 tp_bad;

  assign tp_window = ((seq_guard_state & TpStates) != '0)
                  && ((isol_guard_state & ISOL_ACTIVE) != '0);
  assign tp_source = (access_unit_cfg.len.mode == MODE_MFG) ? access_unit_tp
                                                            : store_guard_record.tp_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_en_prev_q      <= '0;
      tp_source_q       <= '0;
      tp_window_q       <= 1'b0;
      tp_commit_state_q <= 1'b0;
      tp_safe_q         <= 1'b0;
    end else begin
      tp_en_prev_q      <= tp_en;
      tp_source_q       <= tp_source;
      tp_window_q       <= tp_window;
      tp_commit_state_q <= (seq_guard_state & TpCommitStates) != '0;
      tp_safe_q         <= guard_isol_force.force_safe;
    end
  end

  assign tp_commit = count_tp_commit_edge && tp_commit_state_q;

  always_comb begin
    if (!tp_window_q) begin
      tp_allowed = '0;
    end else if (tp_commit) begin
      tp_allowed = tp_source_q;
    end else begin
      tp_allowed = tp_model_q;
    end
  end

  assign tp_bad = tp_en_prev_q != tp_allowed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_model_q <= '0;
    end else if (!tp_window_q || tp_safe_q) begin
      tp_model_q <= '0;
    end else if (tp_commit) begin
      tp_model_q <= tp_source_q;
    end
  end

  a_test_point_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_bad |-> ##2 guard_access_log.cause[CAUSE_TEST_POINT]);

  // Test-point mode
  // tp_mode must be high exactly while the clock controller is in TEST or
  // CAPTURE, in every cycle. Any other value is cause 19 as well.
  logic tp_mode_allowed;
  logic tp_mode_bad;

  assign tp_mode_allowed = (occ_guard_state == OCC_TEST) || (occ_guard_state == OCC_CAPTURE);
  assign tp_mode_bad     = tp_mode != tp_mode_allowed;

  a_tp_mode_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_mode_bad |-> ##3 guard_access_log.cause[CAUSE_TEST_POINT]);

  // Test-point word changes
  // tp_en may change only at the guard's commit edge, at the exit's first step
  // (the state leaves the window and halt states) and at the edge after
  // force_safe rises. Any other change is cause 19, and cause 19 needs a wrong
  // word, a wrong mode or such a change.
  logic tp_change_q;
  logic tp_hold_q;
  logic tp_force_q1;
  logic tp_force_q2;
  logic tp_exit_edge_q;
  logic tp_safe_edge_q;
  logic tp_change_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_change_q    <= 1'b0;
      tp_hold_q      <= 1'b0;
      tp_force_q1    <= 1'b0;
      tp_force_q2    <= 1'b0;
      tp_exit_edge_q <= 1'b0;
      tp_safe_edge_q <= 1'b0;
    end else begin
      tp_change_q    <= tp_en != tp_en_prev_q;
      tp_hold_q      <= (seq_guard_state & TpStates) != '0;
      tp_force_q1    <= guard_isol_force.force_safe;
      tp_force_q2    <= tp_force_q1;
      tp_exit_edge_q <= tp_hold_q && ((seq_guard_state & TpStates) == '0);
      tp_safe_edge_q <= tp_force_q1 && !tp_force_q2;
    end
  end

  assign tp_change_bad = tp_change_q && !(count_tp_commit_edge || tp_exit_edge_q || tp_safe_edge_q);

  a_test_point_change_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_change_bad |-> ##2 guard_access_log.cause[CAUSE_TEST_POINT]);

  // A change at a wrong edge keeps its cause until rst_n
  logic tp_change_fault_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_change_fault_q <= 1'b0;
    end else if (tp_change_bad) begin
      tp_change_fault_q <= 1'b1;
    end
  end

  a_test_point_change_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_change_fault_q |-> check_cause[CAUSE_TEST_POINT] && !check_cause_inv[CAUSE_TEST_POINT]);

  a_test_point_cause_needs_fault :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      guard_access_log.cause[CAUSE_TEST_POINT]
  ) |-> $past(
      tp_mode_bad, 3
  ) || $past(
      tp_bad || tp_change_bad, 2
  ));

  // Run status
  // Both bits that the sequencer reports to the register file equal "state not
  // idle" in every cycle. Any difference is cause 20 three cycles later, the
  // cause needs one, and its check flop holds until rst_n.
  logic run_status_bad;

  assign run_status_bad = (seq_access_status.run_active != (seq_guard_state != SEQ_IDLE))
                       || (seq_access_status.isol_busy != (seq_guard_state != SEQ_IDLE));

  a_run_status_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_status_bad |-> ##3 guard_access_log.cause[CAUSE_RUN_STATUS]);

  a_run_status_cause_needs_fault :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      check_cause[CAUSE_RUN_STATUS]
  ) |-> $past(
      run_status_bad, 2
  ));

  a_run_status_error_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_cause[CAUSE_RUN_STATUS] |=> check_cause[CAUSE_RUN_STATUS]);

  // Low-toggle and train checks
  // Each error is kept true and complemented, holds until rst_n and is in
  // the log one cycle after it is set.
  a_stimulus_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count_toggle_error_q != count_toggle_error_inv_q)
      && (count_train_error_q != count_train_error_inv_q));

  a_toggle_error_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_toggle_error_q |=> count_toggle_error_q);

  a_train_error_held :
  assert property (@(posedge clk) disable iff (!rst_n) count_train_error_q |=> count_train_error_q);

  a_toggle_error_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_toggle_error_q |=> guard_access_log.cause[CAUSE_CONFIG_PAIR]);

  a_train_error_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_train_error_q |=> guard_access_log.cause[CAUSE_COUNT]);

  // Top-up stream checks
  // Causes 22 and 23 reach both check copies in the cycle of the error and
  // the log one cycle later, with the error pair set one cycle after that.
  a_stream_causes_in_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      (check_cause[CAUSE_STREAM_PARITY] == count_stream_parity_error_q)
      && (check_cause_inv[CAUSE_STREAM_PARITY] == count_stream_parity_error_inv_q)
      && (check_cause[CAUSE_STREAM_LENGTH] == count_stream_length_error_q)
      && (check_cause_inv[CAUSE_STREAM_LENGTH] == count_stream_length_error_inv_q));

  a_stream_parity_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_stream_parity_error_q |=> guard_access_log.cause[CAUSE_STREAM_PARITY]
      ##1 safe_err_p && !safe_err_n);

  a_stream_length_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_stream_length_error_q |=> guard_access_log.cause[CAUSE_STREAM_LENGTH]
      ##1 safe_err_p && !safe_err_n);

  // Safe state
  // After any START since rst_n it shows the run in STATUS until rst_n.
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (access_unit_cmd.start) begin
      started_q <= 1'b1;
    end
  end

  a_safe_hold_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_access_log.safe_hold == (guard_isol_force.force_safe && started_q));

  a_force_safe_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_isol_force.force_safe |=> guard_isol_force.force_safe);

  a_hold_quiesce_with_force :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_isol_force.hold_quiesce == guard_isol_force.force_safe);

  // Run control
  a_exit_run_held :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      guard_seq_ctrl.exit_run
  ) |-> !$past(
      log_in_run
  ));

  a_exit_run_only_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      guard_seq_ctrl.exit_run
  ) |-> $past(
      log_in_run
  ));

  a_qch_timeout_with_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_seq_ctrl.qch_timeout |-> guard_seq_ctrl.exit_run);

  a_retry_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_seq_ctrl.retry |=> !guard_seq_ctrl.retry);

  a_retry_diag_with_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_seq_ctrl.retry_diag |-> guard_seq_ctrl.retry);

  // The idle check takes RESULT out of running whatever the log's run flags
  // show, so in a run RESULT reads running until it fires
  a_result_running_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_in_run && !health_idle_error_q |-> guard_access_log.result == RESULT_RUNNING);

  // Result codes
  // A working log drives only the eight codes of the package, and a good code
  // only with both forms of the run record set
  a_result_code_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_access_log.result inside {RESULT_NONE, RESULT_FAIL, RESULT_BIST_FAULT, RESULT_ABORTED,
                                      RESULT_RUNNING, RESULT_COMPLETE, RESULT_INTERMITTENT,
                                      RESULT_PASS});

  a_good_result_needs_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_access_log.result inside {RESULT_PASS, RESULT_INTERMITTENT, RESULT_COMPLETE}
      |-> log_record_q && !shadow_record_inv_q);

  a_good_class_without_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_result_class[3] && !(log_record_q && !shadow_record_inv_q)
      |-> guard_access_log.result == RESULT_BIST_FAULT);

  // Run record
  // Both forms are clear from START, agree in every cycle and are set at the
  // edge at which RESULT leaves running for a run that has ended in the log.
  a_record_forms_agree :
  assert property (@(posedge clk) disable iff (!rst_n) log_record_q != shadow_record_inv_q);

  a_record_cleared_by_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_unit_cmd.start |=> !log_record_q && shadow_record_inv_q);

  a_record_set_at_run_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_access_log.result == RESULT_RUNNING && !access_unit_cmd.start
      ##1 guard_access_log.result != RESULT_RUNNING && !health_idle_error_q
      |-> log_record_q && !shadow_record_inv_q);

  a_record_split_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_record_q == shadow_record_inv_q |=> shadow_record_error_q ##1 guard_access_log.cause[
      CAUSE_RUN_RECORD]);

  // The second copy orders the exit only after the forms split
  a_record_exit_after_split :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      shadow_exit_inv_q
  ) |-> $past(
      log_record_q == shadow_record_inv_q
  ));

  a_record_exit_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      !shadow_exit_inv_q |-> guard_seq_ctrl.exit_run);

  a_record_error_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_cause[CAUSE_RUN_RECORD] |=> check_cause[CAUSE_RUN_RECORD]);

  // Running while both units are idle
  // RESULT leaves running after at most GUARD_IDLE_CYCLES cycles in which it
  // reads running with the sequencer and the isolation unit idle, the cause is
  // logged one cycle later and the error pair one cycle after that.
  logic       idle_running;
  logic [5:0] idle_running_q;

  assign idle_running = guard_access_log.result == RESULT_RUNNING && seq_guard_state == SEQ_IDLE
                     && isol_guard_state == ISOL_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_running_q <= '0;
    end else if (!idle_running) begin
      idle_running_q <= '0;
    end else if (idle_running_q != '1) begin
      idle_running_q <= idle_running_q + 1'b1;
    end
  end

  a_idle_running_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle_running |-> idle_running_q < 6'(GUARD_IDLE_CYCLES));

  a_idle_error_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      health_idle_error_q |-> guard_access_log.result != RESULT_RUNNING
      ##1 guard_access_log.cause[CAUSE_RUN_RECORD] ##1 safe_err_p && !safe_err_n);

  a_idle_error_needs_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      health_idle_error_q
  ) |-> $past(
      log_result_class == RESULT_RUNNING && seq_guard_state == SEQ_IDLE
      && isol_guard_state == ISOL_IDLE
  ));

  // Run lock
  // The guard's lock term holds from the cycle after the backstop arms or the
  // isolation sequence starts until both end, in the safe state until rst_n,
  // and otherwise only while RESULT reads running. The isolation unit's done
  // states, where the partition is released, take no part.
  a_run_lock_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      backstop_armed || guard_isol_force.force_safe
      || (isol_guard_status.busy && isol_guard_state != ISOL_EXIT_DONE
          && isol_guard_state != ISOL_CANCEL_DONE)
      |=> guard_access_log.run_lock);

  a_run_lock_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_access_log.run_lock |-> guard_access_log.result == RESULT_RUNNING || $past(
      backstop_armed || guard_isol_force.force_safe
      || (isol_guard_status.busy && isol_guard_state != ISOL_EXIT_DONE
          && isol_guard_state != ISOL_CANCEL_DONE)
  ));

  // The active expected value never switches under a compare
  a_switch_apart_from_compare :
  assert property (@(posedge clk) disable iff (!rst_n)
      compare_strobe |-> !expected_switch && !$past(
      expected_switch
  ));

endmodule
