// Isolation order and state checks for uvl_isol
module uvl_isol_check
  import uvl_pkg::*;
#(
    parameter int unsigned NUM_QPORTS = NUM_QPORTS_DEFAULT
) (
    input logic                         clk,
    input logic                         rst_n,
    // Only the Q-channel watchdog is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                         access_unit_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input guard_isol_t                  guard_isol_force,
    // Only the entry request is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_isol_t                    seq_isol_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [NUM_QPORTS-1:0] q_reqn,
    input logic                         clamp_en,
    input logic                         scan_en,
    input logic                         rh_req,
    input isol_occ_t                    isol_occ_ctrl,
    // Only entry_done, exit_done and cancelled are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input isol_seq_t                    isol_seq_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [NUM_QPORTS-1:0] q_acceptn,
    input logic                         rh_ack,
    input logic                         wait_expired_q,
    input isol_state_e                  state_q,
    input logic        [NUM_QPORTS-1:0] port_acceptn_sync,
    input logic        [NUM_QPORTS-1:0] port_deny_sync
);

  logic force_safe;
  logic quiesced;

  assign force_safe = guard_isol_force.force_safe;
  assign quiesced   = (q_reqn == '0);

  // State encoding
  a_state_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(state_q));

  // A broken state keeps a clamped partition clamped and heads for the handoff
  a_broken_state_safe :
  assert property (@(posedge clk) disable iff (!rst_n) !$onehot(
      state_q
  ) |=> state_q inside {ISOL_IDLE, ISOL_CANCEL_WAIT, ISOL_SE_OFF, ISOL_SAFE});

  a_broken_state_clamped :
  assert property (@(posedge clk) disable iff (!rst_n) !$onehot(
      state_q
  ) && clamp_en |=> clamp_en && quiesced && !scan_en);

  // Isolation order
  a_scan_en_isolated :
  assert property (@(posedge clk) disable iff (!rst_n) scan_en |-> clamp_en && quiesced);

  a_clamp_quiesced :
  assert property (@(posedge clk) disable iff (!rst_n) clamp_en && !force_safe |-> quiesced);

  a_rh_req_clamped :
  assert property (@(posedge clk) disable iff (!rst_n) rh_req |-> clamp_en);

  a_rh_req_after_clamp :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rh_req
  ) && !$past(
      force_safe
  ) |-> $past(
      clamp_en
  ) && !$past(
      scan_en
  ));

  a_takeover_clamped :
  assert property (@(posedge clk) disable iff (!rst_n)
      isol_occ_ctrl.takeover |-> clamp_en && !rh_req);

  a_handback_in_handoff :
  assert property (@(posedge clk) disable iff (!rst_n) isol_occ_ctrl.handback |-> rh_req);

  a_entry_done_isolated :
  assert property (@(posedge clk) disable iff (!rst_n)
      isol_seq_status.entry_done |-> clamp_en && quiesced);

  a_ports_together :
  assert property (@(posedge clk) disable iff (!rst_n) (q_reqn == '0) || (q_reqn == '1));

  // Q-channel: the cancel raises QREQn only on ports that have answered
  a_cancel_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      state_q == ISOL_CANCEL_RUN
  ) |-> $past(
      (~port_acceptn_sync | port_deny_sync) == '1
  ));

  // Ready wait
  // QREQn falls only on ports that the synchronizers show back in run, so no
  // answer to an earlier request can pass for the new one, and with QREQn
  // high until then a port cannot have left run since.
  a_request_from_run :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      q_reqn[0]
  ) && !$past(
      force_safe || guard_isol_force.hold_quiesce
  ) |-> $past(
      port_acceptn_sync == '1 && port_deny_sync == '0 && q_acceptn == '1
  ));

  // Answer wait
  // One bound from the q_reqn fall, also across QUIESCE -> CANCEL_WAIT. The
  // guard's watchdog expires once the wait has lasted WDOG_QCH cycles, and from
  // then on the wait must not end in a cancel.
  localparam int unsigned AnswerCountW = WDOG_W + 2;
  localparam logic [AnswerCountW-1:0] AnswerMargin = AnswerCountW'(17);

  logic                    answer_wait;
  logic [AnswerCountW-1:0] answer_cycles_q;
  logic [AnswerCountW-1:0] answer_limit_q;

  assign answer_wait = state_q inside {ISOL_QUIESCE, ISOL_CANCEL_WAIT};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_cycles_q <= '0;
    end else if (!answer_wait) begin
      answer_cycles_q <= '0;
    end else if (answer_cycles_q != '1) begin
      answer_cycles_q <= answer_cycles_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_limit_q <= '0;
    end else if (state_q == ISOL_IDLE) begin
      answer_limit_q <= AnswerCountW'(access_unit_cfg.wdog_qch);
    end
  end

  a_answer_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_wait |-> answer_cycles_q <= answer_limit_q + AnswerMargin);

  a_cancel_before_qch_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      state_q == ISOL_CANCEL_RUN
  ) |-> $past(
      answer_cycles_q < answer_limit_q
  ));

  // The ready wait has the same bound from the entry request, and QREQn does
  // not fall once the guard's watchdog can have expired on it. The watchdog
  // registers the wait one cycle after it starts here.
  logic                    ready_wait;
  logic [AnswerCountW-1:0] ready_cycles_q;

  assign ready_wait = (state_q == ISOL_IDLE) && seq_isol_ctrl.entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_cycles_q <= '0;
    end else if (!ready_wait) begin
      ready_cycles_q <= '0;
    end else if (ready_cycles_q != '1) begin
      ready_cycles_q <= ready_cycles_q + 1'b1;
    end
  end

  a_ready_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_wait |-> ready_cycles_q <= answer_limit_q + AnswerMargin + 1'b1);

  a_request_before_qch_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      state_q == ISOL_QUIESCE
  ) |-> $past(
      ready_cycles_q <= answer_limit_q
  ));

  // Guard overrides
  a_force_safe_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      force_safe |=> clamp_en && rh_req && !scan_en && quiesced);

  a_hold_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n) guard_isol_force.hold_quiesce |=> quiesced);

  a_safe_terminal :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ISOL_SAFE |=> state_q == ISOL_SAFE);

  // Every port has accepted the current request
  logic [NUM_QPORTS-1:0] port_accepted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_accepted_q <= '0;
    end else begin
      port_accepted_q <= ~q_reqn & (port_accepted_q | ~q_acceptn);
    end
  end

  a_scan_en_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_en |-> clamp_en && quiesced && port_accepted_q == '1);

  // Quiesce and clamp from the first scan enable until the handoff completes,
  // which is rh_req fallen and rh_ack low, or the rh_ack fall timed out
  logic isolation_held_q;
  logic handoff_seen_q;
  logic handoff_done;

  assign handoff_done = handoff_seen_q && !rh_req
      && (!rh_ack || (state_q == ISOL_RELEASE && wait_expired_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isolation_held_q <= 1'b0;
      handoff_seen_q   <= 1'b0;
    end else if (isolation_held_q && handoff_done) begin
      isolation_held_q <= 1'b0;
      handoff_seen_q   <= 1'b0;
    end else begin
      isolation_held_q <= isolation_held_q || scan_en;
      handoff_seen_q   <= handoff_seen_q || (isolation_held_q && rh_req);
    end
  end

  a_isolated_until_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      isolation_held_q && !handoff_done |-> clamp_en && quiesced);

  // Done and busy levels
  a_done_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(isol_seq_status.exit_done && isol_seq_status.cancelled));

endmodule
