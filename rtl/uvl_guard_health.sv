// State encoding, parity, clock phase, OTP error, test-point, run status and
// idle running checks
//
// We register the inputs once and check them in the next stage, so each error
// flop sees a short cone. The commit edge from uvl_guard_count is the
// exception, because it already marks the registered cycle. Every error flop
// has a complemented twin for the second error rail, and the checks run in a
// run and outside it, since a broken state machine, a lost clk_b phase, a test
// point left enabled or a stuck run status matters in functional operation too.
// The idle check counts cycles in which the log would show running while the
// sequencer and the isolation unit are both idle.
module uvl_guard_health
  import uvl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input seq_state_e                   seq_guard_state,
    input occ_state_e                   occ_guard_state,
    input isol_state_e                  isol_guard_state,
    input store_state_e                 store_guard_state,
    input prpg_guard_t                  prpg_guard_parity,
    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input misr_guard_t                  misr_guard_sig,
    input occ_guard_t                   occ_guard_events,
    input store_guard_t                 store_guard_status,
    input cfg_t                         access_unit_cfg,
    input record_head_t                 store_guard_record,
    input guard_isol_t                  guard_isol_force,
    input status_t                      seq_access_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         count_tp_commit_edge,
    input logic         [TP_GROUPS-1:0] access_unit_tp,
    input logic         [TP_GROUPS-1:0] tp_en,
    input logic                         tp_mode,
    input result_e                      log_result_class,

    output logic health_onehot_error_q,
    output logic health_prpg_parity_error_q,
    output logic health_misr_parity_error_q,
    output logic health_phase_error_q,
    output logic health_otp_uncorrectable_q,
    output logic health_otp_bad_header_q,
    output logic health_record_index_error_q,
    output logic health_test_point_error_q,
    output logic health_run_status_error_q,
    output logic health_idle_error_q,
    output logic health_onehot_error_inv_q,
    output logic health_prpg_parity_error_inv_q,
    output logic health_misr_parity_error_inv_q,
    output logic health_phase_error_inv_q,
    output logic health_otp_uncorrectable_inv_q,
    output logic health_otp_bad_header_inv_q,
    output logic health_record_index_error_inv_q,
    output logic health_test_point_error_inv_q,
    output logic health_run_status_error_inv_q,
    output logic health_idle_error_inv_q
);

  // Registered inputs
  seq_state_e         health_seq_state_q;
  occ_state_e         health_occ_state_q;
  isol_state_e        health_isol_state_q;
  store_state_e       health_store_state_q;
  logic               health_prpg_parity_diff_q;
  logic               health_misr_parity_q;
  logic               health_phase_q;
  logic               health_uncorrectable_q;
  logic               health_bad_header_q;
  logic               health_index_q;
  logic         [3:0] health_onehot_ok;

  // Exactly one bit set, without a population count
  function automatic logic is_onehot(input logic [15:0] vector);
    is_onehot = (vector != '0) && ((vector & (vector - 1'b1)) == '0);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      health_seq_state_q        <= SEQ_IDLE;
      health_occ_state_q        <= OCC_FUNCTIONAL;
      health_isol_state_q       <= ISOL_IDLE;
      health_store_state_q      <= STORE_IDLE;
      health_prpg_parity_diff_q <= 1'b0;
      health_misr_parity_q      <= 1'b0;
      health_phase_q            <= 1'b0;
      health_uncorrectable_q    <= 1'b0;
      health_bad_header_q       <= 1'b0;
      health_index_q            <= 1'b0;
    end else begin
      health_seq_state_q <= seq_guard_state;
      health_occ_state_q <= occ_guard_state;
      health_isol_state_q <= isol_guard_state;
      health_store_state_q <= store_guard_state;
      health_prpg_parity_diff_q <= prpg_guard_parity.parity_predicted
                                 ^ prpg_guard_parity.parity_actual;
      health_misr_parity_q <= misr_guard_sig.parity_error;
      health_phase_q <= occ_guard_events.phase_error;
      health_uncorrectable_q <= store_guard_status.uncorrectable;
      health_bad_header_q <= store_guard_status.bad_header;
      health_index_q <= store_guard_status.index_error;
    end
  end

  // One-hot checks
  assign health_onehot_ok[0] = is_onehot(16'(health_seq_state_q));
  assign health_onehot_ok[1] = is_onehot(16'(health_occ_state_q));
  assign health_onehot_ok[2] = is_onehot(16'(health_isol_state_q));
  assign health_onehot_ok[3] = is_onehot(16'(health_store_state_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      health_onehot_error_q       <= 1'b0;
      health_prpg_parity_error_q  <= 1'b0;
      health_misr_parity_error_q  <= 1'b0;
      health_phase_error_q        <= 1'b0;
      health_otp_uncorrectable_q  <= 1'b0;
      health_otp_bad_header_q     <= 1'b0;
      health_record_index_error_q <= 1'b0;
    end else begin
      health_onehot_error_q       <= !(&health_onehot_ok);
      health_prpg_parity_error_q  <= health_prpg_parity_diff_q;
      health_misr_parity_error_q  <= health_misr_parity_q;
      health_phase_error_q        <= health_phase_q;
      health_otp_uncorrectable_q  <= health_uncorrectable_q;
      health_otp_bad_header_q     <= health_bad_header_q;
      health_record_index_error_q <= health_index_q;
    end
  end

  // Test-point word
  // The word may be nonzero only while the sequencer is in a window or in the
  // halt before its exit and the isolation unit holds the partition active.
  // Our complemented copy loads from the store or TP_ENABLE at our own commit
  // edge, so a commit that the sequencer drops leaves the port on the old word
  // against the new copy. An edge that meets the exit order loads nothing,
  // because the sequencer takes no word once it has left its window states.
  localparam seq_state_e SeqWordStates = seq_state_e'(
      SEQ_SETTLE | SEQ_RECORD | SEQ_SHIFT | SEQ_CAPTURE | SEQ_DRAIN | SEQ_HALT);
  localparam seq_state_e SeqCommitStates = seq_state_e'(
      SEQ_SETTLE | SEQ_RECORD | SEQ_SHIFT | SEQ_CAPTURE | SEQ_DRAIN);
  localparam int unsigned IsolActiveBit = $clog2(ISOL_ACTIVE);

  logic [TP_GROUPS-1:0] health_tp_en_q;
  logic [TP_GROUPS-1:0] health_tp_source_q;
  logic                 health_tp_commit;
  logic                 health_tp_window_q;
  logic                 health_tp_safe_q;
  logic [TP_GROUPS-1:0] health_tp_word_inv_q;
  logic [TP_GROUPS-1:0] health_tp_expected;
  logic                 health_tp_mismatch;
  logic                 health_tp_outside;
  logic                 health_tp_mode_q;
  logic                 health_tp_mode_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      health_tp_en_q     <= '0;
      health_tp_source_q <= '0;
      health_tp_window_q <= 1'b0;
      health_tp_safe_q   <= 1'b0;
      health_tp_mode_q   <= 1'b0;
    end else begin
      health_tp_en_q <= tp_en;
      health_tp_source_q <= (access_unit_cfg.len.mode == MODE_MFG) ? access_unit_tp
                                                                   : store_guard_record.tp_word;
      health_tp_window_q <= ((seq_guard_state & SeqWordStates) != '0)
                          && isol_guard_state[IsolActiveBit];
      health_tp_safe_q <= guard_isol_force.force_safe;
      health_tp_mode_q <= tp_mode;
    end
  end

  assign health_tp_commit = count_tp_commit_edge && ((health_seq_state_q & SeqCommitStates) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      health_tp_word_inv_q <= '1;
    end else if (!health_tp_window_q || health_tp_safe_q) begin
      health_tp_word_inv_q <= '1;
    end else if (health_tp_commit) begin
      health_tp_word_inv_q <= ~health_tp_source_q;
    end
  end

  assign health_tp_expected = health_tp_commit ? health_tp_source_q : ~health_tp_word_inv_q;
  assign health_tp_mismatch = health_tp_window_q && (health_tp_en_q != health_tp_expected);
  assign health_tp_outside  = !health_tp_window_q && (health_tp_en_q != '0);

  // Test-point word changes
  // The port may change only at our commit edge, at the exit's first step and
  // one edge after force_safe rises. The change flop and the three edge flags
  // all describe the edge before the registered cycle.
  logic health_tp_change_q;
  logic health_tp_hold_q;
  logic health_tp_safe_q2;
  logic health_tp_safe_q3;
  logic health_tp_exit_edge;
  logic health_tp_safe_edge;
  logic health_tp_change_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      health_tp_change_q <= 1'b0;
      health_tp_hold_q   <= 1'b0;
      health_tp_safe_q2  <= 1'b0;
      health_tp_safe_q3  <= 1'b0;
    end else begin
      health_tp_change_q <= tp_en != health_tp_en_q;
      health_tp_hold_q   <= (health_seq_state_q & SeqWordStates) != '0;
      health_tp_safe_q2  <= health_tp_safe_q;
      health_tp_safe_q3  <= health_tp_safe_q2;
    end
  end

  assign health_tp_exit_edge = health_tp_hold_q && ((health_seq_state_q & SeqWordStates) == '0);
  assign health_tp_safe_edge = health_tp_safe_q2 && !health_tp_safe_q3;
  assign health_tp_change_bad = health_tp_change_q
                              && !(count_tp_commit_edge || health_tp_exit_edge
                                   || health_tp_safe_edge);

  // A change at a wrong edge is seen once, so its cause holds until rst_n
  logic health_tp_change_held_q;
  logic health_tp_change_held_inv_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      health_tp_change_held_q     <= 1'b0;
      health_tp_change_held_inv_q <= 1'b1;
    end else begin
      health_tp_change_held_q     <= health_tp_change_held_q || health_tp_change_bad;
      health_tp_change_held_inv_q <= health_tp_change_held_inv_q && !health_tp_change_bad;
    end
  end

  // Test-point mode
  // uvl_occ loads tp_mode from the same next state as its state register, so
  // the two agree in every cycle, in a run or not. The safe state takes both
  // out of test together, to HALT and to 0.
  assign health_tp_mode_error = health_tp_mode_q
      != ((health_occ_state_q == OCC_TEST) || (health_occ_state_q == OCC_CAPTURE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      health_test_point_error_q     <= 1'b0;
      health_test_point_error_inv_q <= 1'b1;
    end else begin
      health_test_point_error_q <= health_tp_mismatch || health_tp_outside || health_tp_mode_error
          || health_tp_change_bad || health_tp_change_held_q;
      health_test_point_error_inv_q <= !(health_tp_mismatch || health_tp_outside
          || health_tp_mode_error || health_tp_change_bad) && health_tp_change_held_inv_q;
    end
  end

  // Run status
  // Both report flops must equal "state not idle" in every cycle. The error
  // holds until rst_n, because a report that fails only in a run is not seen
  // again after it.
  logic health_status_run_q;
  logic health_status_busy_q;
  logic health_status_expected;
  logic health_run_status_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      health_status_run_q  <= 1'b0;
      health_status_busy_q <= 1'b0;
    end else begin
      health_status_run_q  <= seq_access_status.run_active;
      health_status_busy_q <= seq_access_status.isol_busy;
    end
  end

  assign health_status_expected = health_seq_state_q != SEQ_IDLE;
  assign health_run_status_bad = (health_status_run_q != health_status_expected)
                               || (health_status_busy_q != health_status_expected);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      health_run_status_error_q     <= 1'b0;
      health_run_status_error_inv_q <= 1'b1;
    end else begin
      health_run_status_error_q     <= health_run_status_error_q || health_run_status_bad;
      health_run_status_error_inv_q <= health_run_status_error_inv_q && !health_run_status_bad;
    end
  end

  // Running while idle
  // A run ends in the log within a few cycles of both units going idle. If
  // the log still shows running after GUARD_IDLE_CYCLES such cycles in a row,
  // its run tracking is broken, and the flag takes RESULT out of running in
  // uvl_guard_shadow. It holds until rst_n, like the run status check.
  localparam int unsigned IdleCountW = $clog2(GUARD_IDLE_CYCLES);
  localparam logic [IdleCountW-1:0] IdleCountLast = IdleCountW'(GUARD_IDLE_CYCLES - 1);

  logic                  health_idle_running;
  logic                  health_idle_bad;
  logic [IdleCountW-1:0] health_idle_count_q;

  assign health_idle_running = (log_result_class == RESULT_RUNNING)
                             && (seq_guard_state == SEQ_IDLE) && (isol_guard_state == ISOL_IDLE);
  assign health_idle_bad = health_idle_running && (health_idle_count_q == IdleCountLast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      health_idle_count_q <= '0;
    end else if (!health_idle_running) begin
      health_idle_count_q <= '0;
    end else if (health_idle_count_q != IdleCountLast) begin
      health_idle_count_q <= health_idle_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      health_idle_error_q     <= 1'b0;
      health_idle_error_inv_q <= 1'b1;
    end else begin
      health_idle_error_q     <= health_idle_error_q || health_idle_bad;
      health_idle_error_inv_q <= health_idle_error_inv_q && !health_idle_bad;
    end
  end

  // Complemented copies for the second error rail
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      health_onehot_error_inv_q       <= 1'b1;
      health_prpg_parity_error_inv_q  <= 1'b1;
      health_misr_parity_error_inv_q  <= 1'b1;
      health_phase_error_inv_q        <= 1'b1;
      health_otp_uncorrectable_inv_q  <= 1'b1;
      health_otp_bad_header_inv_q     <= 1'b1;
      health_record_index_error_inv_q <= 1'b1;
    end else begin
      health_onehot_error_inv_q       <= &health_onehot_ok;
      health_prpg_parity_error_inv_q  <= !health_prpg_parity_diff_q;
      health_misr_parity_error_inv_q  <= !health_misr_parity_q;
      health_phase_error_inv_q        <= !health_phase_q;
      health_otp_uncorrectable_inv_q  <= !health_uncorrectable_q;
      health_otp_bad_header_inv_q     <= !health_bad_header_q;
      health_record_index_error_inv_q <= !health_index_q;
    end
  end

endmodule
