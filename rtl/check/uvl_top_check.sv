// Checks that span units: isolation around test pulses, the test-point
// enables, the abort bound and the fail FIFO contents
module uvl_top_check
  import uvl_pkg::*;
#(
    parameter int unsigned NUM_QPORTS = NUM_QPORTS_DEFAULT
) (
    input logic                          clk,
    input logic                          rst_sync_n,
    input logic         [NUM_QPORTS-1:0] q_reqn,
    input logic         [NUM_QPORTS-1:0] q_acceptn,
    input logic                          clamp_en,
    input logic                          scan_en,
    input logic                          rh_req,
    input logic                          rh_ack,
    input logic         [ TP_GROUPS-1:0] tp_en,
    input logic                          tp_mode,
    input seq_state_e                    seq_guard_state,
    // Only a few fields of each bundle are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_isol_t                     seq_isol_ctrl,
    input guard_isol_t                   guard_isol_force,
    input occ_seq_t                      occ_seq_status,
    input occ_guard_t                    occ_guard_events,
    input occ_isol_t                     occ_isol_status,
    input isol_guard_t                   isol_guard_status,
    input isol_state_e                   isol_guard_state,
    input cmd_t                          access_unit_cmd,
    input access_diag_t                  access_diag_pop,
    input diag_access_t                  diag_access_status
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned AbortBound = 256;
  localparam int unsigned AbortCountW = $clog2(AbortBound + 1);

  logic rst_n;

  assign rst_n = rst_sync_n;

  // Isolation around test pulses
  // A test pulse is a gate enable of the OCC outside functional clocking. The
  // handoff completes when rh_req has fallen and rh_ack is low, or when the
  // wait for the rh_ack fall has run out.
  logic [NUM_QPORTS-1:0] port_accepted_q;
  logic                  test_pulse;
  logic                  isolation_needed;
  logic                  isolation_held_q;
  logic                  handoff_seen_q;
  logic                  handoff_done;

  assign test_pulse = (u_occ.gate_a_enable_q || u_occ.gate_b_enable_q)
      && !occ_isol_status.functional_clocks;
  assign isolation_needed = test_pulse || scan_en;
  assign handoff_done = handoff_seen_q && !rh_req
      && (!rh_ack || (isol_guard_state == ISOL_RELEASE && u_isol.wait_expired_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_accepted_q  <= '0;
      isolation_held_q <= 1'b0;
      handoff_seen_q   <= 1'b0;
    end else begin
      port_accepted_q <= ~q_reqn & (port_accepted_q | ~q_acceptn);
      if (isolation_held_q && handoff_done) begin
        isolation_held_q <= 1'b0;
        handoff_seen_q   <= 1'b0;
      end else begin
        isolation_held_q <= isolation_held_q || isolation_needed;
        handoff_seen_q   <= handoff_seen_q || (isolation_held_q && rh_req);
      end
    end
  end

  a_test_pulse_isolated :
  assert property (@(posedge clk) disable iff (!rst_n)
      isolation_needed |-> clamp_en && q_reqn == '0 && port_accepted_q == '1);

  a_isolated_until_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      isolation_held_q && !handoff_done |-> clamp_en && q_reqn == '0);

  // Test-point enables
  // Inside the windows the word moves only with the scan_en port high on
  // both sides of the change. The guard's safe state clears it at once, and
  // otherwise it never moves at or between the pulses of a capture train.
  logic                 tp_windows;
  logic                 tp_capture_pulse;
  logic                 tp_changed;
  logic [TP_GROUPS-1:0] tp_en_past_q;
  logic                 tp_scan_en_past_q;
  logic                 tp_force_past_q;
  logic                 tp_busy_past_q;
  logic                 tp_pulse_past_q;

  assign tp_windows       = seq_isol_ctrl.windows;
  assign tp_capture_pulse = occ_guard_events.capture_pulse_a || occ_guard_events.capture_pulse_b;
  assign tp_changed       = tp_en != tp_en_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_en_past_q      <= '0;
      tp_scan_en_past_q <= 1'b0;
      tp_force_past_q   <= 1'b0;
      tp_busy_past_q    <= 1'b0;
      tp_pulse_past_q   <= 1'b0;
    end else begin
      tp_en_past_q      <= tp_en;
      tp_scan_en_past_q <= scan_en;
      tp_force_past_q   <= guard_isol_force.force_safe;
      tp_busy_past_q    <= occ_seq_status.capture_busy;
      tp_pulse_past_q   <= tp_capture_pulse;
    end
  end

  a_tp_en_stable_scan_en_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_changed && tp_windows && !tp_force_past_q |-> scan_en && tp_scan_en_past_q);

  a_tp_en_stable_in_train :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_changed && !tp_force_past_q |-> !tp_busy_past_q && !tp_pulse_past_q);

  a_tp_en_isolated :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_en != '0 |-> clamp_en && q_reqn == '0 && port_accepted_q == '1
      && (tp_windows || seq_guard_state == SEQ_HALT));

  a_tp_en_zero_in_safe_state :
  assert property (@(posedge clk) disable iff (!rst_n) tp_force_past_q |-> tp_en == '0 && !tp_mode);

  // Test-point mode only while the partition clocks pass test pulses only
  a_tp_mode_test_clocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_mode |-> !occ_isol_status.functional_clocks && clamp_en && q_reqn == '0
      && port_accepted_q == '1);

  a_tp_mode_no_functional_edge_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_mode && u_occ.gate_a_enable_q
      |-> occ_guard_events.shift_pulse || occ_guard_events.capture_pulse_a);

  a_tp_mode_no_functional_edge_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_mode && u_occ.gate_b_enable_q
      |-> occ_guard_events.shift_pulse || occ_guard_events.capture_pulse_b);

  // Abort bound
  // An abort that the guard takes, or a BIST fault that it finds, once every
  // port has accepted and before the run has raised rh_req
  logic                   abort_trigger;
  logic                   abort_rh_req_seen_q;
  logic                   abort_waiting_q;
  logic [AbortCountW-1:0] abort_waited_q;

  assign abort_trigger = u_guard.u_log.log_in_run && isol_guard_status.all_accepted
      && !abort_rh_req_seen_q && (u_guard.u_log.log_abort_taken
      || (u_guard.u_log.log_cause_new & u_guard.u_log.CAUSE_BIST_MASK) != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_rh_req_seen_q <= 1'b0;
      abort_waiting_q     <= 1'b0;
      abort_waited_q      <= '0;
    end else if (access_unit_cmd.start) begin
      abort_rh_req_seen_q <= 1'b0;
      abort_waiting_q     <= 1'b0;
      abort_waited_q      <= '0;
    end else begin
      abort_rh_req_seen_q <= abort_rh_req_seen_q || rh_req;
      abort_waiting_q     <= (abort_waiting_q || abort_trigger) && !rh_req;
      if ((abort_waiting_q || abort_trigger) && !rh_req) begin
        abort_waited_q <= abort_waited_q + 1'b1;
      end else begin
        abort_waited_q <= '0;
      end
    end
  end

  a_abort_reaches_rh_req :
  assert property (@(posedge clk) disable iff (!rst_n) abort_waited_q < AbortCountW'(AbortBound));

  // Fail FIFO against a shifting reference queue, and the drop count
  // A push meets the FIFO as it was before a pop in the same cycle.
  localparam int unsigned QueueCountW = $clog2(FAIL_FIFO_DEPTH + 1);

  fail_entry_t [FAIL_FIFO_DEPTH-1:0] queue_q;
  logic        [    QueueCountW-1:0] queue_count_q;
  logic        [    FAIL_DROP_W-1:0] queue_dropped_q;
  logic                              queue_push;
  logic                              queue_pop;
  logic                              queue_refused;

  assign queue_push = u_diag.diag_push;
  assign queue_pop = access_diag_pop.pop && queue_count_q != '0;
  assign queue_refused = queue_push && !queue_pop && queue_count_q == QueueCountW'(FAIL_FIFO_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q         <= '0;
      queue_count_q   <= '0;
      queue_dropped_q <= '0;
    end else if (access_unit_cmd.log_clear) begin
      queue_count_q   <= '0;
      queue_dropped_q <= '0;
    end else begin
      fail_entry_t [FAIL_FIFO_DEPTH-1:0] queue;
      logic        [    QueueCountW-1:0] count;
      queue = queue_q;
      count = queue_count_q;
      if (queue_pop) begin
        queue = queue >> $bits(fail_entry_t);
        count = count - 1'b1;
      end
      if (queue_push && !queue_refused) begin
        queue[count] = u_diag.diag_result_entry_q1;
        count        = count + 1'b1;
      end
      queue_q       <= queue;
      queue_count_q <= count;
      if (queue_refused && queue_dropped_q != '1) begin
        queue_dropped_q <= queue_dropped_q + 1'b1;
      end
    end
  end

  a_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      diag_access_status.count == queue_count_q
      && diag_access_status.head_valid == (queue_count_q != '0));

  a_fifo_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      diag_access_status.head_valid |-> diag_access_status.head == queue_q[0]);

  a_fifo_drops_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      diag_access_status.dropped == queue_dropped_q);

endmodule
