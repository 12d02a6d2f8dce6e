// Clock controller checks
module uvl_occ_check
  import uvl_pkg::*;
(
    input logic        clk,
    input logic        clk_b,
    input logic        rst_n,
    // Only a few fields of each bundle are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_occ_t    seq_occ_ctrl,
    input isol_occ_t   isol_occ_ctrl,
    input guard_isol_t guard_isol_force,
    input occ_isol_t   occ_isol_status,
    input occ_seq_t    occ_seq_status,
    input occ_guard_t  occ_guard_events,
    input occ_state_e  occ_guard_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        b_edge_q,
    input logic        phase_lock_q,
    input logic        gate_a_enable_q,
    input logic        gate_b_enable_q,
    input logic        tp_mode
);

  localparam int unsigned OFF_CYCLES = 6;

  // Encoding
  a_state_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(occ_guard_state));

  a_broken_state_halts :
  assert property (@(posedge clk) disable iff (!rst_n) !$onehot(
      occ_guard_state
  ) |=> occ_guard_state == OCC_HALT);

  a_halt_gates_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      occ_guard_state == OCC_HALT |-> !gate_a_enable_q && !gate_b_enable_q);

  a_halt_until_handback :
  assert property (@(posedge clk) disable iff (!rst_n)
      occ_guard_state == OCC_HALT && !isol_occ_ctrl.handback |=> occ_guard_state == OCC_HALT);

  // B pulses and shifts land on B edges of a locked phase
  a_shift_on_b_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      occ_guard_events.shift_pulse |-> b_edge_q && phase_lock_q);

  a_capture_b_on_b_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      occ_guard_events.capture_pulse_b |-> b_edge_q && phase_lock_q);

  a_pulse_events_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      (occ_guard_events.shift_pulse || occ_guard_events.capture_pulse_a) |-> gate_a_enable_q);

  a_pulse_b_events_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      (occ_guard_events.shift_pulse || occ_guard_events.capture_pulse_b) |-> gate_b_enable_q);

  // In test mode a gate opens only for a counted pulse
  a_gate_a_only_for_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_a_enable_q && !occ_guard_state[0] |->
      occ_guard_events.shift_pulse || occ_guard_events.capture_pulse_a);

  a_gate_b_only_for_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_b_enable_q && !occ_guard_state[0] |->
      occ_guard_events.shift_pulse || occ_guard_events.capture_pulse_b);

  // Safe state closes both gates
  a_force_safe_gates_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_isol_force.force_safe |=> !gate_a_enable_q && !gate_b_enable_q);

  // Test-point mode only in the test states, so it is low while either clock
  // is functional or handed over, and it falls as the handback starts
  a_tp_mode_test_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_mode == (occ_guard_state inside {OCC_TEST, OCC_CAPTURE}));

  a_tp_mode_off_at_handback :
  assert property (@(posedge clk) disable iff (!rst_n) $past(isol_occ_ctrl.handback) |-> !tp_mode);

  a_tp_mode_off_in_safe_state :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      guard_isol_force.force_safe
  ) |-> !tp_mode);

  // Handover leaves both gates closed for OFF_CYCLES
  logic [3:0] closed_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_count_q <= '0;
    end else if (gate_a_enable_q || gate_b_enable_q) begin
      closed_count_q <= '0;
    end else if (closed_count_q != '1) begin
      closed_count_q <= closed_count_q + 4'd1;
    end
  end

  a_test_clocks_after_off_time :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      occ_isol_status.test_clocks
  ) |-> closed_count_q >= 4'(OFF_CYCLES));

  a_functional_after_off_time :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      occ_isol_status.functional_clocks
  ) |-> closed_count_q >= 4'(OFF_CYCLES));

  // Pulses per train never above the programmed count
  logic [1:0] train_pulses_a_m1_q;
  logic [1:0] train_pulses_b_m1_q;
  logic [2:0] train_a_count_q;
  logic [2:0] train_b_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_pulses_a_m1_q <= '0;
      train_pulses_b_m1_q <= '0;
      train_a_count_q     <= '0;
      train_b_count_q     <= '0;
    end else if (occ_guard_events.capture_start) begin
      train_pulses_a_m1_q <= seq_occ_ctrl.capture_cfg.pulses_a_m1;
      train_pulses_b_m1_q <= seq_occ_ctrl.capture_cfg.pulses_b_m1;
      train_a_count_q     <= '0;
      train_b_count_q     <= '0;
    end else begin
      if (occ_guard_events.capture_pulse_a) begin
        train_a_count_q <= train_a_count_q + 3'd1;
      end
      if (occ_guard_events.capture_pulse_b) begin
        train_b_count_q <= train_b_count_q + 3'd1;
      end
    end
  end

  a_train_a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      train_a_count_q <= {1'b0, train_pulses_a_m1_q} + 3'd1);

  a_train_b_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      train_b_count_q <= {1'b0, train_pulses_b_m1_q} + 3'd1);

  // A train that nothing stops gives exactly the programmed pulses. Its last
  // pulse event comes in the same cycle as capture_done, so it is added here.
  // A stop in the cycle of capture_start already cuts the new train.
  logic train_cut_q;
  logic train_stop;

  assign train_stop = seq_occ_ctrl.stop || !seq_occ_ctrl.run || isol_occ_ctrl.handback
      || guard_isol_force.force_safe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_cut_q <= 1'b0;
    end else if (occ_guard_events.capture_start) begin
      train_cut_q <= train_stop;
    end else if (train_stop) begin
      train_cut_q <= 1'b1;
    end
  end

  a_train_exact_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      occ_seq_status.capture_done && !train_cut_q && !seq_occ_ctrl.stop && seq_occ_ctrl.run
      |-> (train_a_count_q + 3'(occ_guard_events.capture_pulse_a)
           == {1'b0, train_pulses_a_m1_q} + 3'd1)
      && (train_b_count_q + 3'(occ_guard_events.capture_pulse_b)
          == {1'b0, train_pulses_b_m1_q} + 3'd1));

  a_no_pulse_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_occ_ctrl.stop |=> !occ_guard_events.capture_pulse_a && !occ_guard_events.capture_pulse_b
      && !occ_guard_events.shift_pulse);

  // Capture window, from the edge after capture_start to the edge of its last
  // pulse. Gate A pulses at every clk edge that ends a cycle with its enable
  // high, gate B only when that edge is also a B edge. The train is built from
  // the capture setting of the cycle before capture_start.
  logic [1:0] accept_a_m1_q;
  logic [1:0] accept_b_m1_q;
  logic [1:0] window_a_m1_q;
  logic [1:0] window_b_m1_q;
  logic       window_q;
  logic       window_cut_q;
  logic [2:0] window_a_count_q;
  logic [2:0] window_b_count_q;
  logic       in_window;
  logic       pulse_a;
  logic       pulse_b;
  logic [2:0] window_a_total;
  logic [2:0] window_b_total;
  logic [2:0] window_a_wanted;
  logic [2:0] window_b_wanted;

  assign in_window       = window_q && !occ_guard_events.capture_start;
  assign pulse_a         = gate_a_enable_q;
  assign pulse_b         = gate_b_enable_q && b_edge_q;
  assign window_a_total  = window_a_count_q + 3'(pulse_a);
  assign window_b_total  = window_b_count_q + 3'(pulse_b);
  assign window_a_wanted = {1'b0, window_a_m1_q} + 3'd1;
  assign window_b_wanted = {1'b0, window_b_m1_q} + 3'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_a_m1_q    <= '0;
      accept_b_m1_q    <= '0;
      window_a_m1_q    <= '0;
      window_b_m1_q    <= '0;
      window_q         <= 1'b0;
      window_cut_q     <= 1'b0;
      window_a_count_q <= '0;
      window_b_count_q <= '0;
    end else begin
      accept_a_m1_q <= seq_occ_ctrl.capture_cfg.pulses_a_m1;
      accept_b_m1_q <= seq_occ_ctrl.capture_cfg.pulses_b_m1;
      if (occ_guard_events.capture_start) begin
        window_a_m1_q    <= accept_a_m1_q;
        window_b_m1_q    <= accept_b_m1_q;
        window_q         <= 1'b1;
        window_cut_q     <= train_stop;
        window_a_count_q <= '0;
        window_b_count_q <= '0;
      end else if (window_q) begin
        window_a_count_q <= window_a_total;
        window_b_count_q <= window_b_total;
        window_cut_q     <= window_cut_q || train_stop;
        if (!occ_seq_status.capture_busy) begin
          window_q <= 1'b0;
        end
      end
    end
  end

  a_window_pulses_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_window |-> window_a_total <= window_a_wanted && window_b_total <= window_b_wanted);

  a_window_pulses_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_window && !occ_seq_status.capture_busy && occ_seq_status.capture_done && !window_cut_q
      && !train_stop |-> window_a_total == window_a_wanted && window_b_total == window_b_wanted);

  // Outside the windows test mode opens both gates together, for shifts only
  a_shift_pairs_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_window && !occ_isol_status.functional_clocks |-> gate_a_enable_q == gate_b_enable_q);

  // The latched gate enables hold through the high phase of their clocks
  logic gate_a_latched_q;
  logic gate_b_latched_q;

  always_ff @(posedge clk) begin
    gate_a_latched_q <= u_gate_a.clk_gate_enable_latched;
  end

  always_ff @(posedge clk_b) begin
    gate_b_latched_q <= u_gate_b.clk_gate_enable_latched;
  end

  a_gate_a_enable_held :
  assert property (@(negedge clk) disable iff (!rst_n)
      u_gate_a.clk_gate_enable_latched == gate_a_latched_q);

  a_gate_b_enable_held :
  assert property (@(negedge clk_b) disable iff (!rst_n)
      u_gate_b.clk_gate_enable_latched == gate_b_latched_q);

  a_takeover_handback_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(isol_occ_ctrl.takeover && isol_occ_ctrl.handback));

endmodule
