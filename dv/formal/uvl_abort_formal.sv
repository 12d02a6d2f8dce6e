// Abort bound proof wrapper for uvl_seq, uvl_isol and uvl_guard together
module uvl_abort_formal
  import uvl_pkg::*;
#(
    parameter int unsigned NUM_QPORTS = 1
) (
    input logic                           clk,
    input logic                           rst_release,
    input cfg_t                           cfg_free,
    input logic          [ TP_GROUPS-1:0] tp_word_free,
    input cmd_t                           cmd_free,
    input store_seq_t                     store_seq_record,
    input decomp_seq_t                    decomp_seq_free,
    input record_head_t                   store_guard_record,
    input store_guard_t                   store_guard_status,
    input store_state_e                   store_guard_state,
    input occ_seq_t                       occ_seq_status,
    input occ_isol_t                      occ_isol_status,
    input occ_guard_t                     occ_guard_events,
    input occ_state_e                     occ_guard_state,
    input logic                           tp_mode,
    input prpg_guard_t                    prpg_guard_parity,
    input decomp_prpg_t                   decomp_inject_free,
    input decomp_guard_t                  decomp_guard_free,
    input misr_guard_t                    misr_guard_sig,
    input logic          [NUM_QPORTS-1:0] q_acceptn,
    input logic          [NUM_QPORTS-1:0] q_deny,
    input logic          [NUM_QPORTS-1:0] q_active,
    input logic                           rh_ack,
    input logic                           droop_warn
);

  localparam int unsigned BoundW = 9;
  localparam logic [BoundW-1:0] Bound = BoundW'(256);

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    rst_n  <= rst_n || rst_release;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Configuration at small sizes, locked after reset
  cfg_t     cfg_q;
  cfg_len_t cfg_inv;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q <= cfg_free;
    end
  end

  assign cfg_inv = ~cfg_q.len;

  // TP_ENABLE, locked with the configuration
  logic [TP_GROUPS-1:0] tp_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tp_word_q <= tp_word_free;
    end
  end

  always_comb begin
    assume (cfg_q.len.shift_len != '0 && cfg_q.len.shift_len <= 8'd2);
    assume (cfg_q.len.pattern_last <= 8'd1);
    assume (cfg_q.len.interval_last <= 4'd1);
    assume (cfg_q.capture.stagger != 3'd7);
    assume (cfg_q.wdog_qch != '0 && cfg_q.wdog_qch <= 16'd3);
    assume (cfg_q.wdog_reset != '0 && cfg_q.wdog_reset <= 16'd3);
    assume (cfg_q.wdog_otp != '0 && cfg_q.wdog_progress != '0);
    assume (cfg_q.droop_limit != '0 && cfg_q.droop_limit <= 16'd3);
    assume (cfg_q.droop_resume <= 12'd3);
  end

  // Commands as uvl_access gives them: START only while no run is locked and
  // the log is clear, one command at a time
  seq_store_t                   seq_store_ctrl;
  seq_prpg_t                    seq_prpg_ctrl;
  seq_decomp_t                  seq_decomp_ctrl;
  seq_tester_t                  seq_compact_tester;
  seq_unload_t                  seq_unload_tag;
  seq_xmask_t                   seq_xmask_base;
  seq_occ_t                     seq_occ_ctrl;
  seq_isol_t                    seq_isol_ctrl;
  seq_guard_t                   seq_guard_events;
  seq_state_e                   seq_guard_state;
  status_t                      seq_access_status;
  isol_seq_t                    isol_seq_status;
  isol_occ_t                    isol_occ_ctrl;
  isol_guard_t                  isol_guard_status;
  isol_state_e                  isol_guard_state;
  guard_seq_t                   guard_seq_ctrl;
  guard_diag_t                  guard_diag_ctrl;
  guard_isol_t                  guard_isol_force;
  log_t                         guard_access_log;
  logic                         safe_err_p;
  logic                         safe_err_n;
  logic        [NUM_QPORTS-1:0] q_reqn;
  logic                         clamp_en;
  logic                         scan_en;
  logic                         rh_req;
  logic        [ TP_GROUPS-1:0] tp_en;
  cmd_t                         cmd_q;
  logic                         run_locked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_q        <= '0;
      run_locked_q <= 1'b0;
    end else begin
      cmd_q <= cmd_free;
      run_locked_q <= cmd_free.start || seq_access_status.run_active
          || guard_access_log.result == RESULT_RUNNING;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!cmd_free.start || (!run_locked_q && !cmd_q.start
              && guard_access_log.result == RESULT_NONE));
      assume (!cmd_free.log_clear || (!run_locked_q && !cmd_q.start));
      assume (!(cmd_free.start && (cmd_free.abort || cmd_free.log_clear)));
    end
  end

  uvl_seq u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .access_unit_cfg   (cfg_q),
      .access_unit_cmd   (cmd_q),
      .access_unit_tp    (tp_word_q),
      .store_seq_record  (store_seq_record),
      .decomp_seq_ready  (decomp_seq_free),
      .occ_seq_status    (occ_seq_status),
      .isol_seq_status   (isol_seq_status),
      .guard_seq_ctrl    (guard_seq_ctrl),
      .guard_isol_force  (guard_isol_force),
      .seq_store_ctrl    (seq_store_ctrl),
      .seq_prpg_ctrl     (seq_prpg_ctrl),
      .seq_decomp_ctrl   (seq_decomp_ctrl),
      .seq_compact_tester(seq_compact_tester),
      .seq_unload_tag    (seq_unload_tag),
      .seq_xmask_base    (seq_xmask_base),
      .seq_occ_ctrl      (seq_occ_ctrl),
      .seq_isol_ctrl     (seq_isol_ctrl),
      .seq_guard_events  (seq_guard_events),
      .seq_guard_state   (seq_guard_state),
      .seq_access_status (seq_access_status),
      .tp_en             (tp_en)
  );

  uvl_isol #(
      .NUM_QPORTS(NUM_QPORTS)
  ) u_isol (
      .clk              (clk),
      .rst_n            (rst_n),
      .access_unit_cfg  (cfg_q),
      .seq_isol_ctrl    (seq_isol_ctrl),
      .occ_isol_status  (occ_isol_status),
      .guard_isol_force (guard_isol_force),
      .q_acceptn        (q_acceptn),
      .q_deny           (q_deny),
      .q_active         (q_active),
      .rh_ack           (rh_ack),
      .droop_warn       (droop_warn),
      .q_reqn           (q_reqn),
      .clamp_en         (clamp_en),
      .scan_en          (scan_en),
      .rh_req           (rh_req),
      .isol_seq_status  (isol_seq_status),
      .isol_occ_ctrl    (isol_occ_ctrl),
      .isol_guard_status(isol_guard_status),
      .isol_guard_state (isol_guard_state)
  );

  uvl_guard u_guard (
      .clk                 (clk),
      .rst_n               (rst_n),
      .access_unit_cfg     (cfg_q),
      .access_guard_cfg_inv(cfg_inv),
      .access_unit_cmd     (cmd_q),
      .seq_guard_events    (seq_guard_events),
      .seq_guard_state     (seq_guard_state),
      .seq_access_status   (seq_access_status),
      .seq_unload_tag      (seq_unload_tag),
      .seq_prpg_ctrl       (seq_prpg_ctrl),
      .store_guard_record  (store_guard_record),
      .store_guard_status  (store_guard_status),
      .store_guard_state   (store_guard_state),
      .prpg_guard_parity   (prpg_guard_parity),
      .decomp_prpg_inject  (decomp_inject_free),
      .decomp_guard_stream (decomp_guard_free),
      .misr_guard_sig      (misr_guard_sig),
      .occ_guard_events    (occ_guard_events),
      .occ_guard_state     (occ_guard_state),
      .isol_guard_status   (isol_guard_status),
      .isol_guard_state    (isol_guard_state),
      .access_unit_tp      (tp_word_q),
      .tp_en               (tp_en),
      .tp_mode             (tp_mode),
      .guard_seq_ctrl      (guard_seq_ctrl),
      .guard_diag_ctrl     (guard_diag_ctrl),
      .guard_isol_force    (guard_isol_force),
      .guard_access_log    (guard_access_log),
      .safe_err_p          (safe_err_p),
      .safe_err_n          (safe_err_n)
  );

  // An abort that the guard takes, or a BIST fault that it finds, while every
  // port has accepted and before this run has raised rh_req
  logic              trigger;
  logic              rh_req_seen_q;
  logic              waiting_q;
  logic [BoundW-1:0] waited_q;

  assign trigger = u_guard.u_log.log_in_run && isol_guard_status.all_accepted && !rh_req_seen_q
      && (u_guard.u_log.log_abort_taken
          || (u_guard.u_log.log_cause_new & u_guard.u_log.CAUSE_BIST_MASK) != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || cmd_q.start) begin
      rh_req_seen_q <= 1'b0;
      waiting_q     <= 1'b0;
      waited_q      <= '0;
    end else begin
      rh_req_seen_q <= rh_req_seen_q || rh_req;
      waiting_q     <= (waiting_q || trigger) && !rh_req;
      if ((waiting_q || trigger) && !rh_req) begin
        waited_q <= waited_q + 1'b1;
      end else begin
        waited_q <= '0;
      end
    end
  end

  // A Q-channel timeout logged while the entry's answer wait is in force
  // reaches rh_req within the same bound, by the exit or by the backstop
  logic              qch_trigger;
  logic              answer_wait;
  logic              qch_waiting_q;
  logic [BoundW-1:0] qch_waited_q;

  assign answer_wait = isol_guard_state == ISOL_QUIESCE || isol_guard_state == ISOL_CANCEL_WAIT;
  assign qch_trigger = u_guard.u_log.log_in_run && answer_wait && !rh_req_seen_q
      && u_guard.u_log.log_cause_new[CAUSE_TIMEOUT_QCH];

  always_ff @(posedge clk) begin
    if (!rst_n || cmd_q.start) begin
      qch_waiting_q <= 1'b0;
      qch_waited_q  <= '0;
    end else begin
      qch_waiting_q <= (qch_waiting_q || qch_trigger) && !rh_req;
      if ((qch_waiting_q || qch_trigger) && !rh_req) begin
        qch_waited_q <= qch_waited_q + 1'b1;
      end else begin
        qch_waited_q <= '0;
      end
    end
  end

  // Lemmas for the induction: from the cycle after the trigger the guard's
  // backstop is armed and counts at least as far as we do, and its safe state
  // raises rh_req one cycle later
  logic                                         backstop_armed;
  logic                                         backstop_force;
  logic [$clog2(GUARD_BACKSTOP_CYCLES + 1)-1:0] backstop_count;

  assign backstop_armed = u_guard.u_backstop.backstop_armed;
  assign backstop_force = u_guard.u_backstop.backstop_force_q;
  assign backstop_count = u_guard.u_backstop.backstop_count_q;

  logic backstop_force_past_q;

  always_ff @(posedge clk) begin
    backstop_force_past_q <= rst_n && backstop_force;
  end

  // The backstop decides on the safe state only in a run whose ports have
  // all accepted, or whose entry answer wait has timed out (the answer wait
  // runs from the first rise of qch_wait to its first fall, so a timeout of
  // the wait for the ports before the request does not count). The decision
  // is checked rather than the rise of force_safe, because a START in the
  // deciding cycle belongs to the next run.
  logic quiesced_q;
  logic qch_wait_past_q;
  logic requested_q;
  logic answered_q;
  logic qch_answer;
  logic decide_safe;

  assign qch_answer = guard_seq_ctrl.qch_timeout && !answered_q
      && (requested_q || isol_guard_status.qch_wait);

  always_ff @(posedge clk) begin
    qch_wait_past_q <= rst_n && isol_guard_status.qch_wait;
    if (!rst_n || cmd_q.start) begin
      quiesced_q  <= 1'b0;
      requested_q <= 1'b0;
      answered_q  <= 1'b0;
    end else begin
      if (isol_guard_status.qch_wait) begin
        requested_q <= 1'b1;
      end
      if (qch_wait_past_q && !isol_guard_status.qch_wait) begin
        answered_q <= 1'b1;
      end
      if (isol_guard_status.all_accepted || qch_answer) begin
        quiesced_q <= 1'b1;
      end
    end
  end

  assign decide_safe = backstop_armed && !backstop_force && backstop_count == $bits(
      backstop_count
  )'(GUARD_BACKSTOP_CYCLES - 1);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (waited_q < Bound);
      assert (rh_req_seen_q == u_guard.u_backstop.backstop_handoff_seen_q);
      assert (!waiting_q || u_guard.u_backstop.backstop_accepted_seen_q);
      assert (backstop_count < $bits(backstop_count)'(GUARD_BACKSTOP_CYCLES));
      assert (!waiting_q || rh_req || backstop_force || (backstop_armed
              && BoundW'(backstop_count) + BoundW'(1) >= waited_q));
      assert (!(waiting_q && backstop_force) || waited_q <= BoundW'(GUARD_BACKSTOP_CYCLES + 2));
      assert (!backstop_force_past_q || rh_req);
      assert (qch_waited_q < Bound);
      assert (!(u_guard.u_log.log_in_run && answer_wait) || !u_guard.u_backstop.backstop_answered_q);
      assert (!(u_guard.u_log.log_in_run && u_isol.ready_wait_q)
              || !u_guard.u_backstop.backstop_answered_q);
      assert (!qch_waiting_q || u_guard.u_backstop.backstop_qch_seen_q
              || u_guard.u_backstop.backstop_qch_answer);
      assert (!qch_waiting_q || rh_req || backstop_force || (backstop_armed
              && BoundW'(backstop_count) + BoundW'(1) >= qch_waited_q));
      assert (qch_wait_past_q == u_guard.u_backstop.backstop_qch_wait_q);
      assert (answered_q == u_guard.u_backstop.backstop_answered_q);
      assert (requested_q == u_guard.u_backstop.backstop_requested_q);
      assert (!u_guard.u_backstop.backstop_accepted_seen_q || quiesced_q);
      assert (!u_guard.u_backstop.backstop_qch_seen_q || quiesced_q);
      assert (!decide_safe || quiesced_q || isol_guard_status.all_accepted || qch_answer);
    end
  end

endmodule
