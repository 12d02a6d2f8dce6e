// Isolation order proof wrapper for uvl_isol and uvl_occ
module uvl_isol_formal
  import uvl_pkg::*;
#(
    parameter int unsigned NUM_QPORTS = NUM_QPORTS_DEFAULT
) (
    input logic                       clk,
    input logic                       clk_b,
    input logic                       init,
    input logic                       rst_release,
    input logic                       rst_b_n,
    input cfg_t                       cfg_free,
    input seq_isol_t                  seq_isol_free,
    input seq_occ_t                   seq_occ_free,
    input logic                       force_safe_free,
    input logic      [NUM_QPORTS-1:0] q_acceptn_free,
    input logic      [NUM_QPORTS-1:0] q_deny_free,
    input logic      [NUM_QPORTS-1:0] q_active_free,
    input logic                       rh_ack_free,
    input logic                       droop_warn_free
);

  // Reset, released once in step with clk
  logic rst_n;

  always_ff @(posedge clk) begin
    rst_n <= rst_n | rst_release;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n);
    end
  end

  // Configuration, locked while the controller runs
  cfg_t cfg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q <= cfg_free;
    end
  end

  // Small waits, so the wait bounds are reached within the proof
  always_comb begin
    assume (cfg_q.wdog_qch != '0 && cfg_q.wdog_qch <= 16'd3);
    assume (cfg_q.wdog_reset != '0 && cfg_q.wdog_reset <= 16'd3);
    assume (cfg_q.droop_limit != '0 && cfg_q.droop_limit <= 16'd3);
    assume (cfg_q.droop_resume <= 12'd3);
  end

  // Inputs sampled in clk
  seq_isol_t                    seq_isol_q;
  seq_occ_t                     seq_occ_q;
  guard_isol_t                  guard_isol_q;
  logic        [NUM_QPORTS-1:0] q_acceptn_q;
  logic        [NUM_QPORTS-1:0] q_deny_q;
  logic        [NUM_QPORTS-1:0] q_active_q;
  logic                         rh_ack_q;
  logic                         droop_warn_q;

  always_ff @(posedge clk) begin
    seq_isol_q   <= seq_isol_free;
    seq_occ_q    <= seq_occ_free;
    q_acceptn_q  <= q_acceptn_free;
    q_deny_q     <= q_deny_free;
    q_active_q   <= q_active_free;
    rh_ack_q     <= rh_ack_free;
    droop_warn_q <= droop_warn_free;
  end

  always_comb begin
    assume (seq_occ_q.capture_cfg.stagger != 3'd7);
  end

  // The guard's safe state holds until rst_n
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_isol_q <= '0;
    end else if (force_safe_free) begin
      guard_isol_q.force_safe   <= 1'b1;
      guard_isol_q.hold_quiesce <= 1'b1;
    end
  end

  logic        [NUM_QPORTS-1:0] q_reqn;
  logic                         clamp_en;
  logic                         scan_en;
  logic                         rh_req;
  isol_seq_t                    isol_seq_status;
  isol_occ_t                    isol_occ_ctrl;
  isol_guard_t                  isol_guard_status;
  isol_state_e                  isol_guard_state;
  logic                         part_clk_a;
  logic                         part_clk_b;
  logic                         tp_mode;
  occ_seq_t                     occ_seq_status;
  occ_isol_t                    occ_isol_status;
  occ_guard_t                   occ_guard_events;
  occ_state_e                   occ_guard_state;

  uvl_isol #(
      .NUM_QPORTS(NUM_QPORTS)
  ) u_isol (
      .clk              (clk),
      .rst_n            (rst_n),
      .access_unit_cfg  (cfg_q),
      .seq_isol_ctrl    (seq_isol_q),
      .occ_isol_status  (occ_isol_status),
      .guard_isol_force (guard_isol_q),
      .q_acceptn        (q_acceptn_q),
      .q_deny           (q_deny_q),
      .q_active         (q_active_q),
      .rh_ack           (rh_ack_q),
      .droop_warn       (droop_warn_q),
      .q_reqn           (q_reqn),
      .clamp_en         (clamp_en),
      .scan_en          (scan_en),
      .rh_req           (rh_req),
      .isol_seq_status  (isol_seq_status),
      .isol_occ_ctrl    (isol_occ_ctrl),
      .isol_guard_status(isol_guard_status),
      .isol_guard_state (isol_guard_state)
  );

  uvl_occ u_occ (
      .clk             (clk),
      .clk_b           (clk_b),
      .rst_n           (rst_n),
      .rst_b_n         (rst_b_n),
      .seq_occ_ctrl    (seq_occ_q),
      .isol_occ_ctrl   (isol_occ_ctrl),
      .guard_isol_force(guard_isol_q),
      .part_clk_a      (part_clk_a),
      .part_clk_b      (part_clk_b),
      .tp_mode         (tp_mode),
      .occ_seq_status  (occ_seq_status),
      .occ_isol_status (occ_isol_status),
      .occ_guard_events(occ_guard_events),
      .occ_guard_state (occ_guard_state)
  );

  // Q-channel ports and the reset controller keep their protocols
  logic [NUM_QPORTS-1:0] q_reqn_past_q;
  logic [NUM_QPORTS-1:0] q_acceptn_past_q;
  logic [NUM_QPORTS-1:0] q_deny_past_q;
  logic                  rh_req_past_q;
  logic                  rh_ack_past_q;

  always_ff @(posedge clk) begin
    q_reqn_past_q    <= q_reqn;
    q_acceptn_past_q <= q_acceptn_q;
    q_deny_past_q    <= q_deny_q;
    rh_req_past_q    <= rh_req;
    rh_ack_past_q    <= rh_ack_q;
  end

  always_comb begin
    if (!rst_n) begin
      assume (q_acceptn_q == '1 && q_deny_q == '0 && !rh_ack_q);
    end else begin
      for (int unsigned port = 0; port < NUM_QPORTS; port++) begin
        assume (q_acceptn_q[port] || !q_deny_q[port]);
        assume (q_acceptn_q[port] || !q_acceptn_past_q[port] || !q_reqn_past_q[port]);
        assume (!q_acceptn_q[port] || q_acceptn_past_q[port] || q_reqn_past_q[port]);
        assume (!q_deny_q[port] || q_deny_past_q[port] || !q_reqn_past_q[port]);
        assume (q_deny_q[port] || !q_deny_past_q[port] || q_reqn_past_q[port]);
      end
      assume (!rh_ack_q || rh_ack_past_q || rh_req_past_q);
      assume (rh_ack_q || !rh_ack_past_q || !rh_req_past_q);
    end
  end

  // Every port has answered the current request with an accept
  logic [NUM_QPORTS-1:0] accepted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_q <= '0;
    end else begin
      accepted_q <= ~q_reqn & (accepted_q | ~q_acceptn_q);
    end
  end

  // From the first test pulse or scan enable until the handoff has completed.
  // The handoff completes when rh_req has fallen and rh_ack is low, or when
  // the wait for the rh_ack fall has run out, which is a logged BIST fault.
  logic test_pulse;
  logic isolated_needed;
  logic hold_q;
  logic handoff_seen_q;
  logic handoff_done;

  assign test_pulse = (u_occ.gate_a_enable_q || u_occ.gate_b_enable_q)
      && !occ_isol_status.functional_clocks;
  assign isolated_needed = test_pulse || scan_en;
  assign handoff_done = handoff_seen_q && !rh_req
      && (!rh_ack_q || (isol_guard_state == ISOL_RELEASE && u_isol.wait_expired_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q         <= 1'b0;
      handoff_seen_q <= 1'b0;
    end else if (hold_q && handoff_done) begin
      hold_q         <= 1'b0;
      handoff_seen_q <= 1'b0;
    end else begin
      hold_q         <= hold_q || isolated_needed;
      handoff_seen_q <= handoff_seen_q || (hold_q && rh_req);
    end
  end

  // Answer wait: one bound from the q_reqn fall, and no cancel once it has
  // lasted WDOG_QCH cycles, when the guard's watchdog expires
  localparam int unsigned AnswerCountW = 5;
  localparam logic [AnswerCountW-1:0] AnswerMargin = AnswerCountW'(17);

  logic                           answer_wait;
  logic                           cancel_run_entered;
  logic        [AnswerCountW-1:0] answer_cycles_q;
  logic        [AnswerCountW-1:0] answer_cycles_past_q;
  logic        [AnswerCountW-1:0] answer_limit;
  isol_state_e                    state_past_q;

  assign answer_wait = isol_guard_state inside {ISOL_QUIESCE, ISOL_CANCEL_WAIT};
  assign answer_limit = AnswerCountW'(cfg_q.wdog_qch);
  assign cancel_run_entered = isol_guard_state == ISOL_CANCEL_RUN
      && state_past_q == ISOL_CANCEL_WAIT;

  always_ff @(posedge clk) begin
    if (!rst_n || !answer_wait) begin
      answer_cycles_q <= '0;
    end else if (answer_cycles_q != '1) begin
      answer_cycles_q <= answer_cycles_q + 1'b1;
    end
    answer_cycles_past_q <= answer_cycles_q;
    state_past_q         <= isol_guard_state;
  end

  // Ready wait: QREQn falls only on ports that are back in run, within
  // WDOG_QCH of the entry request, and the wait has the answer wait's bound
  logic                    ready_wait;
  logic                    request_made;
  logic [AnswerCountW-1:0] ready_cycles_q;
  logic [AnswerCountW-1:0] ready_cycles_past_q;

  assign ready_wait   = isol_guard_state == ISOL_IDLE && seq_isol_q.entry;
  assign request_made = q_reqn_past_q == '1 && q_reqn == '0 && !guard_isol_q.force_safe;

  always_ff @(posedge clk) begin
    if (!rst_n || !ready_wait) begin
      ready_cycles_q <= '0;
    end else if (ready_cycles_q != '1) begin
      ready_cycles_q <= ready_cycles_q + 1'b1;
    end
    ready_cycles_past_q <= ready_cycles_q;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!isolated_needed || (clamp_en && q_reqn == '0 && accepted_q == '1));
      assert (!(hold_q && !handoff_done) || (clamp_en && q_reqn == '0));
      assert (!answer_wait || answer_cycles_q <= answer_limit + AnswerMargin);
      assert (!cancel_run_entered || answer_cycles_past_q < answer_limit);
      assert (!request_made || (q_acceptn_past_q == '1 && q_deny_past_q == '0));
      assert (!request_made || ready_cycles_past_q <= answer_limit);
      assert (!ready_wait || ready_cycles_q <= answer_limit + AnswerMargin + 1'b1);
    end
  end

endmodule
