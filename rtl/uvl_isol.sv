// Partition isolation: Q-channel quiesce, clamp, scan enable and reset handoff
//
// A one-hot state machine walks the partition from functional operation into
// test (quiesce every bus port, clamp, clock takeover) and back out through the
// reset handoff, or cancels the quiesce when a port denies or the run ends
// before every port has accepted. A run asks for the quiesce only once every
// port is back in run, and one that ends before that asks for nothing. The
// isolation outputs are flops decoded from the next state, and the guard's
// force_safe enters their inputs directly. A small droop block turns the
// synchronized warning into the shift pause or a droop abort while the
// sequencer is in its windows.
module uvl_isol
  import uvl_pkg::*;
#(
    parameter int unsigned NUM_QPORTS = NUM_QPORTS_DEFAULT
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Only the mode, droop and two watchdog fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                         access_unit_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  seq_isol_t                    seq_isol_ctrl,
    input  occ_isol_t                    occ_isol_status,
    input  guard_isol_t                  guard_isol_force,
    input  logic        [NUM_QPORTS-1:0] q_acceptn,
    input  logic        [NUM_QPORTS-1:0] q_deny,
    input  logic        [NUM_QPORTS-1:0] q_active,
    input  logic                         rh_ack,
    input  logic                         droop_warn,
    output logic        [NUM_QPORTS-1:0] q_reqn,
    output logic                         clamp_en,
    output logic                         scan_en,
    output logic                         rh_req,
    output isol_seq_t                    isol_seq_status,
    output isol_occ_t                    isol_occ_ctrl,
    output isol_guard_t                  isol_guard_status,
    output isol_state_e                  isol_guard_state
);

  // State bit positions
  localparam int unsigned IdleBit = $clog2(ISOL_IDLE);
  localparam int unsigned QuiesceBit = $clog2(ISOL_QUIESCE);
  localparam int unsigned CancelWaitBit = $clog2(ISOL_CANCEL_WAIT);
  localparam int unsigned CancelRunBit = $clog2(ISOL_CANCEL_RUN);
  localparam int unsigned ClampBit = $clog2(ISOL_CLAMP);
  localparam int unsigned TakeoverBit = $clog2(ISOL_TAKEOVER);
  localparam int unsigned ActiveBit = $clog2(ISOL_ACTIVE);
  localparam int unsigned ScanOffBit = $clog2(ISOL_SE_OFF);
  localparam int unsigned HandoffBit = $clog2(ISOL_HANDOFF);
  localparam int unsigned HandbackBit = $clog2(ISOL_HANDBACK);
  localparam int unsigned ReleaseBit = $clog2(ISOL_RELEASE);
  localparam int unsigned UnclampBit = $clog2(ISOL_UNCLAMP);
  localparam int unsigned WakeBit = $clog2(ISOL_WAKE);
  localparam int unsigned SafeBit = $clog2(ISOL_SAFE);
  localparam int unsigned ExitDoneBit = $clog2(ISOL_EXIT_DONE);
  localparam int unsigned CancelDoneBit = $clog2(ISOL_CANCEL_DONE);

  // Our own wait bound runs this many cycles past the guard's watchdog, so the
  // guard always sees the timeout and logs it before we move on.
  localparam int unsigned WaitCountW = WDOG_W + 1;
  localparam logic [WaitCountW-1:0] WaitMargin = WaitCountW'(16);

  // Synchronizer depth of the port answers
  localparam int unsigned AnswerStages = 2;
  localparam int unsigned AgeW = $clog2(AnswerStages + 1);
  localparam logic [AgeW-1:0] AgeFresh = AgeW'(AnswerStages);

  localparam int unsigned ResumeW = $bits(access_unit_cfg.droop_resume);
  localparam int unsigned LimitW = $bits(access_unit_cfg.droop_limit);

  // Synchronized inputs
  logic [NUM_QPORTS-1:0] port_acceptn_sync;
  logic [NUM_QPORTS-1:0] port_deny_sync;
  logic                  reset_ack_sync;
  logic                  droop_warn_sync;

  uvl_sync #(
      .WIDTH      (NUM_QPORTS),
      .STAGES     (AnswerStages),
      .RESET_VALUE({NUM_QPORTS{1'b1}})
  ) u_sync_acceptn (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(q_acceptn),
      .sync_out(port_acceptn_sync)
  );

  uvl_sync #(
      .WIDTH      (NUM_QPORTS),
      .STAGES     (AnswerStages),
      .RESET_VALUE('0)
  ) u_sync_deny (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(q_deny),
      .sync_out(port_deny_sync)
  );

  uvl_sync #(
      .WIDTH      (1),
      .STAGES     (AnswerStages),
      .RESET_VALUE(1'b0)
  ) u_sync_ack (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(rh_ack),
      .sync_out(reset_ack_sync)
  );

  uvl_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sync_droop (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(droop_warn),
      .sync_out(droop_warn_sync)
  );

  // Port summaries
  // For two cycles after a q_reqn or rh_req edge the synchronizers still
  // hold answers to the previous level, so every wait ignores them until
  // answer_fresh. Otherwise a late answer to the last request would pass for
  // the answer to the new one.
  logic answer_fresh;
  logic port_ready_all;
  logic port_accept_all;
  logic port_answer_all;
  logic port_deny_any;
  logic port_run_all;
  logic reset_ack_high;
  logic reset_ack_low;

  // The ready check needs no answer age, because it is made only with QREQn
  // high. The synchronizers reset to the run values, which is true of a
  // partition that is reset with rst_n.
  assign port_ready_all  = (&port_acceptn_sync) & ~(|port_deny_sync);
  assign port_accept_all = answer_fresh & (&(~port_acceptn_sync));
  assign port_answer_all = answer_fresh & (&(~port_acceptn_sync | port_deny_sync));
  assign port_deny_any   = answer_fresh & (|port_deny_sync);
  assign port_run_all    = answer_fresh & port_ready_all;
  assign reset_ack_high  = answer_fresh & reset_ack_sync;
  assign reset_ack_low   = answer_fresh & ~reset_ack_sync;

  // Requests from the sequencer and the guard
  logic run_end_request;
  logic force_safe;

  assign run_end_request = seq_isol_ctrl.exit | seq_isol_ctrl.cancel;
  assign force_safe      = guard_isol_force.force_safe;

  // State machine
  isol_state_e                           state_q;
  isol_state_e                           state_d;
  logic                                  state_change;
  logic                                  busy_q;
  logic                                  ready_wait_q;
  logic                                  wait_expired_q;
  logic                                  answer_in_time;
  logic                                  took_over_q;
  logic                                  accepted_q;
  logic                                  denied_q;

  // Broken encoding
  // Every decode reads state_decode, which is all zero unless state_q is
  // one-hot, so an upset that sets a second bit cannot pass for the first
  // state in item order. Only the default branch acts on such a state.
  logic        [$bits(isol_state_e)-1:0] state_decode;
  logic                                  state_onehot;

  assign state_onehot = (state_q != '0) && ((state_q & (state_q - 1'b1)) == '0);
  assign state_decode = state_onehot ? state_q : '0;

  // Plain case on purpose: unique would flag the random state before reset
  always_comb begin
    state_d = state_q;
    case (1'b1)
      // Ready wait
      // A port that is still leaving the last handshake must not see QREQn
      // fall, and its old answer would pass for the new one. We wait in IDLE
      // with the request high, and a run that ends here asks for nothing.
      state_decode[IdleBit]: begin
        if (seq_isol_ctrl.entry) begin
          if (run_end_request || wait_expired_q) begin
            state_d = ISOL_CANCEL_DONE;
          end else if (port_ready_all && (!ready_wait_q || answer_in_time)) begin
            state_d = ISOL_QUIESCE;
          end
        end
      end

      // Exit before every port has accepted is the Q-channel timeout exit
      state_decode[QuiesceBit]: begin
        if (seq_isol_ctrl.exit || wait_expired_q) begin
          state_d = ISOL_SE_OFF;
        end else if (seq_isol_ctrl.cancel || port_deny_any) begin
          state_d = ISOL_CANCEL_WAIT;
        end else if (port_accept_all) begin
          state_d = ISOL_CLAMP;
        end
      end

      state_decode[CancelWaitBit]: begin
        if (seq_isol_ctrl.exit || wait_expired_q) begin
          state_d = ISOL_SE_OFF;
        end else if (port_answer_all && answer_in_time) begin
          state_d = ISOL_CANCEL_RUN;
        end
      end

      state_decode[CancelRunBit]: begin
        if (port_run_all || wait_expired_q) begin
          state_d = ISOL_CANCEL_DONE;
        end
      end

      // Entry
      state_decode[ClampBit]: begin
        if (run_end_request) begin
          state_d = ISOL_SE_OFF;
        end else begin
          state_d = ISOL_TAKEOVER;
        end
      end

      // A run that ends in mid handover drops the request and leaves through
      // HANDBACK, which the OCC accepts from any state of the takeover.
      state_decode[TakeoverBit]: begin
        if (run_end_request) begin
          state_d = ISOL_SE_OFF;
        end else if (occ_isol_status.test_clocks) begin
          state_d = ISOL_ACTIVE;
        end
      end

      state_decode[ActiveBit]: begin
        if (run_end_request) begin
          state_d = ISOL_SE_OFF;
        end
      end

      // Exit
      state_decode[ScanOffBit]: begin
        state_d = ISOL_HANDOFF;
      end

      state_decode[HandoffBit]: begin
        if (reset_ack_high) begin
          state_d = took_over_q ? ISOL_HANDBACK : ISOL_RELEASE;
        end
      end

      state_decode[HandbackBit]: begin
        if (occ_isol_status.functional_clocks) begin
          state_d = ISOL_RELEASE;
        end
      end

      state_decode[ReleaseBit]: begin
        if (reset_ack_low || wait_expired_q) begin
          state_d = ISOL_UNCLAMP;
        end
      end

      state_decode[UnclampBit]: begin
        state_d = ISOL_WAKE;
      end

      state_decode[WakeBit]: begin
        if (port_run_all || wait_expired_q) begin
          state_d = ISOL_EXIT_DONE;
        end
      end

      state_decode[ExitDoneBit], state_decode[CancelDoneBit]: begin
        if (!seq_isol_ctrl.entry) begin
          state_d = ISOL_IDLE;
        end
      end

      state_decode[SafeBit]: begin
        state_d = ISOL_SAFE;
      end

      // A state that is not one-hot is a BIST fault for the guard. Once every
      // port has accepted we keep the partition isolated and take the exit,
      // before that we cancel the quiesce, and with no run we go idle.
      default: begin
        if (!busy_q) begin
          state_d = ISOL_IDLE;
        end else if (accepted_q) begin
          state_d = ISOL_SE_OFF;
        end else begin
          state_d = ISOL_CANCEL_WAIT;
        end
      end
    endcase

    if (force_safe) begin
      state_d = ISOL_SAFE;
    end
  end

  assign state_change = (state_d != state_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ISOL_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Run flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      took_over_q <= 1'b0;
      accepted_q  <= 1'b0;
      denied_q    <= 1'b0;
    end else if (state_d[IdleBit]) begin
      took_over_q <= 1'b0;
      accepted_q  <= 1'b0;
      denied_q    <= 1'b0;
    end else begin
      if (state_d[TakeoverBit]) begin
        took_over_q <= 1'b1;
      end
      if (state_d[ClampBit]) begin
        accepted_q <= 1'b1;
      end
      if ((state_decode[QuiesceBit] || state_decode[CancelWaitBit]) && port_deny_any) begin
        denied_q <= 1'b1;
      end
    end
  end

  // Wait bound
  // The answer wait keeps the bound of its q_reqn edge when a deny or a cancel
  // moves it from QUIESCE to CANCEL_WAIT, as the guard's Q-channel watchdog
  // does. Restarting it there would let the guard's backstop act first.
  logic                  wait_bounded;
  logic                  wait_restart;
  logic [WaitCountW-1:0] wait_count_q;
  logic [WaitCountW-1:0] wait_limit_answer_q;
  logic [WaitCountW-1:0] wait_limit_qch_q;
  logic [WaitCountW-1:0] wait_limit_reset_q;
  logic [WaitCountW-1:0] wait_limit;

  assign wait_bounded = state_decode[QuiesceBit] | state_decode[CancelWaitBit] | state_decode[CancelRunBit] |
      state_decode[ReleaseBit] | state_decode[WakeBit] | (state_decode[IdleBit] & ready_wait_q);
  assign wait_restart = state_change & ~(state_decode[QuiesceBit] & state_d[CancelWaitBit]);
  assign wait_limit = state_decode[ReleaseBit] ? wait_limit_reset_q : wait_limit_qch_q;

  // The guard's watchdog expires when the answer wait has lasted WDOG_QCH
  // cycles as wait_count_q counts them. From then on CANCEL_WAIT takes no
  // answer and leaves through the exit, so a logged Q-channel timeout of the
  // entry never ends in a cancel that the guard would then force safe. The
  // ready wait takes no port back from then on either, so its timeout never
  // meets a QREQn fall.
  assign answer_in_time = (wait_count_q < wait_limit_answer_q);

  // Configuration is locked during a run, so the limits are loaded while idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_limit_answer_q <= '0;
      wait_limit_qch_q    <= '0;
      wait_limit_reset_q  <= '0;
    end else if (state_decode[IdleBit]) begin
      wait_limit_answer_q <= WaitCountW'(access_unit_cfg.wdog_qch);
      wait_limit_qch_q    <= WaitCountW'(access_unit_cfg.wdog_qch) + WaitMargin;
      wait_limit_reset_q  <= WaitCountW'(access_unit_cfg.wdog_reset) + WaitMargin;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count_q   <= '0;
      wait_expired_q <= 1'b0;
    end else if (wait_restart || !wait_bounded) begin
      wait_count_q   <= '0;
      wait_expired_q <= 1'b0;
    end else begin
      if (!wait_expired_q) begin
        wait_count_q <= wait_count_q + 1'b1;
      end
      wait_expired_q <= (wait_count_q >= wait_limit);
    end
  end

  // Droop pause and abort
  logic               droop_bist;
  logic               droop_mfg;
  logic               pause_q;
  logic               droop_abort_q;
  logic [ResumeW-1:0] resume_left_q;
  logic [ LimitW-1:0] limit_left_q;
  logic               resume_reached;
  logic               limit_reached;

  assign droop_bist     = seq_isol_ctrl.windows && (access_unit_cfg.len.mode == MODE_BIST);
  assign droop_mfg      = seq_isol_ctrl.windows && (access_unit_cfg.len.mode == MODE_MFG);
  assign resume_reached = (resume_left_q <= ResumeW'(1));
  assign limit_reached  = (limit_left_q <= LimitW'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_q <= 1'b0;
    end else if (!droop_bist) begin
      pause_q <= 1'b0;
    end else if (droop_warn_sync) begin
      pause_q <= 1'b1;
    end else if (resume_reached) begin
      pause_q <= 1'b0;
    end
  end

  // A resume delay of 0 behaves as 1, the first low cycle ends the pause
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_left_q <= '0;
    end else if (droop_warn_sync) begin
      resume_left_q <= access_unit_cfg.droop_resume;
    end else if (pause_q && !resume_reached) begin
      resume_left_q <= resume_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_left_q <= '0;
    end else if (!pause_q) begin
      limit_left_q <= access_unit_cfg.droop_limit;
    end else if (!limit_reached) begin
      limit_left_q <= limit_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      droop_abort_q <= 1'b0;
    end else if (state_d[IdleBit]) begin
      droop_abort_q <= 1'b0;
    end else if ((pause_q && limit_reached) || (droop_mfg && droop_warn_sync)) begin
      droop_abort_q <= 1'b1;
    end
  end

  // Isolation outputs
  logic                  quiesce_d;
  logic                  clamp_d;
  logic                  handoff_d;
  logic                  q_reqn_d;
  logic                  rh_req_d;
  logic [NUM_QPORTS-1:0] q_reqn_q;
  logic                  clamp_en_q;
  logic                  scan_en_q;
  logic                  rh_req_q;
  logic                  request_edge;
  logic [      AgeW-1:0] answer_age_q;

  assign quiesce_d = ~(state_d[IdleBit] | state_d[CancelRunBit] | state_d[WakeBit] |
      state_d[ExitDoneBit] | state_d[CancelDoneBit]);
  assign clamp_d = state_d[ClampBit] | state_d[TakeoverBit] | state_d[ActiveBit] |
      state_d[ScanOffBit] | state_d[HandoffBit] | state_d[HandbackBit] | state_d[ReleaseBit] |
      state_d[SafeBit];
  assign handoff_d = state_d[HandoffBit] | state_d[HandbackBit] | state_d[SafeBit];

  // force_safe and hold_quiesce act on the flop inputs, not only through the
  // state, so they still work when the next-state logic is broken
  assign q_reqn_d = ~(quiesce_d | force_safe | guard_isol_force.hold_quiesce);
  assign rh_req_d = handoff_d | force_safe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_reqn_q   <= '1;
      clamp_en_q <= 1'b0;
      scan_en_q  <= 1'b0;
      rh_req_q   <= 1'b0;
    end else begin
      q_reqn_q   <= {NUM_QPORTS{q_reqn_d}};
      clamp_en_q <= clamp_d | force_safe;
      scan_en_q  <= state_d[ActiveBit] & seq_isol_ctrl.scan_en & ~force_safe;
      rh_req_q   <= rh_req_d;
    end
  end

  // Answer age
  assign request_edge = (q_reqn_d != q_reqn_q[0]) | (rh_req_d != rh_req_q);
  assign answer_fresh = (answer_age_q == AgeFresh);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_age_q <= '0;
    end else if (request_edge) begin
      answer_age_q <= '0;
    end else if (!answer_fresh) begin
      answer_age_q <= answer_age_q + 1'b1;
    end
  end

  assign q_reqn   = q_reqn_q;
  assign clamp_en = clamp_en_q;
  assign scan_en  = scan_en_q;
  assign rh_req   = rh_req_q;

  // Status to the sequencer, the OCC and the guard
  logic entry_done_q;
  logic exit_done_q;
  logic cancelled_q;
  logic takeover_q;
  logic handback_q;
  logic qch_wait_q;
  logic ack_wait_q;
  logic wake_wait_d;
  logic ack_wait_d;

  // The wake waits start one cycle late so that the guard restarts its
  // Q-channel watchdog between the answer wait and the wake wait.
  assign wake_wait_d = (state_d[CancelRunBit] | state_d[WakeBit]) & ~state_change;
  assign ack_wait_d = state_d[HandoffBit] | state_d[ReleaseBit] |
      (state_d[SafeBit] & ~reset_ack_sync);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      ready_wait_q <= 1'b0;
      entry_done_q <= 1'b0;
      exit_done_q  <= 1'b0;
      cancelled_q  <= 1'b0;
      takeover_q   <= 1'b0;
      handback_q   <= 1'b0;
      qch_wait_q   <= 1'b0;
      ack_wait_q   <= 1'b0;
    end else begin
      busy_q       <= ~state_d[IdleBit] | force_safe;
      ready_wait_q <= state_d[IdleBit] & seq_isol_ctrl.entry;
      entry_done_q <= state_d[ActiveBit] & ~force_safe;
      exit_done_q  <= state_d[ExitDoneBit] & ~force_safe;
      cancelled_q  <= state_d[CancelDoneBit] & ~force_safe;
      takeover_q   <= state_d[TakeoverBit];
      handback_q   <= state_d[HandbackBit];
      qch_wait_q   <= state_d[QuiesceBit] | state_d[CancelWaitBit] | wake_wait_d;
      ack_wait_q   <= ack_wait_d;
    end
  end

  always_comb begin
    isol_seq_status             = '0;
    isol_seq_status.entry_done  = entry_done_q;
    isol_seq_status.cancelled   = cancelled_q;
    isol_seq_status.exit_done   = exit_done_q;
    isol_seq_status.pause       = pause_q;
    isol_seq_status.denied      = denied_q;
    isol_seq_status.droop_abort = droop_abort_q;
  end

  always_comb begin
    isol_occ_ctrl          = '0;
    isol_occ_ctrl.takeover = takeover_q;
    isol_occ_ctrl.handback = handback_q;
  end

  always_comb begin
    isol_guard_status                 = '0;
    isol_guard_status.qch_wait        = qch_wait_q;
    isol_guard_status.ready_wait      = ready_wait_q;
    isol_guard_status.ack_wait        = ack_wait_q;
    isol_guard_status.all_accepted    = accepted_q;
    isol_guard_status.handoff_request = rh_req_q;
    isol_guard_status.pause           = pause_q;
    isol_guard_status.denied          = denied_q;
    isol_guard_status.cancelled       = cancelled_q;
    isol_guard_status.droop_abort     = droop_abort_q;
    isol_guard_status.busy            = busy_q;
  end

  assign isol_guard_state = state_q;

endmodule
