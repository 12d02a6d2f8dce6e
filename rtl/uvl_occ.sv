// On-chip clock controller for the two partition clocks
//
// Each partition clock passes through its own clock gate, and each gate is
// enabled by one clk flop that is high exactly in the cycle that ends at a
// wanted rising edge, so a pulse is never cut. After reset both gates pass
// their clocks. On a takeover both gates close for OFF_CYCLES, then pulses come
// only from shift strobes and capture trains of the sequencer. The clk_b phase
// is learnt from a toggle flop in clk_b, and a toggle that stops or slips
// after it was seen running is reported as a phase error.
module uvl_occ
  import uvl_pkg::*;
(
    input  logic        clk,
    input  logic        clk_b,
    input  logic        rst_n,
    input  logic        rst_b_n,
    input  seq_occ_t    seq_occ_ctrl,
    input  isol_occ_t   isol_occ_ctrl,
    // The quiesce hold is for uvl_isol only
    /* verilator lint_off UNUSEDSIGNAL */
    input  guard_isol_t guard_isol_force,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        part_clk_a,
    output logic        part_clk_b,
    output logic        tp_mode,
    output occ_seq_t    occ_seq_status,
    output occ_isol_t   occ_isol_status,
    output occ_guard_t  occ_guard_events,
    output occ_state_e  occ_guard_state
);

  // Both gates stay closed this many clk cycles across a handover, which is
  // three clk_b periods and leaves two whole clk_b cycles without an edge.
  localparam int unsigned OFF_CYCLES = 6;
  localparam int unsigned OFF_COUNT_W = 3;
  localparam int unsigned TRAIN_W = 16;
  localparam int unsigned OFFSET_W = 5;

  // State bits
  localparam int unsigned FunctionalBit = 0;
  localparam int unsigned ToTestBit = 1;
  localparam int unsigned TestBit = 2;
  localparam int unsigned CaptureBit = 3;
  localparam int unsigned ToFuncBit = 4;
  localparam int unsigned HaltBit = 5;

  // clk_b phase toggle
  logic clk_b_rst_n;
  logic clk_b_toggle_q;

  uvl_reset_sync u_clk_b_rst_sync (
      .clk        (clk_b),
      .async_rst_n(rst_b_n),
      .sync_rst_n (clk_b_rst_n)
  );

  always_ff @(posedge clk_b or negedge clk_b_rst_n) begin
    if (!clk_b_rst_n) begin
      clk_b_toggle_q <= 1'b0;
    end else begin
      clk_b_toggle_q <= ~clk_b_toggle_q;
    end
  end

  // Toggle sampled in clk
  // rst_b_n can move the toggle at any time, so it enters through a
  // synchronizer. While clk_b runs the path is synchronous and the delay is
  // exactly two edges, so a change seen here always lands in a cycle that ends
  // at an edge that is not a B edge.
  logic toggle_sync;
  logic toggle_seen_q;
  logic toggle_change;
  logic toggle_change_d1_q;
  logic toggle_change_d2_q;

  uvl_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_toggle_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(clk_b_toggle_q),
      .sync_out(toggle_sync)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      toggle_seen_q      <= 1'b0;
      toggle_change_d1_q <= 1'b0;
      toggle_change_d2_q <= 1'b0;
    end else begin
      toggle_seen_q      <= toggle_sync;
      toggle_change_d1_q <= toggle_change;
      toggle_change_d2_q <= toggle_change_d1_q;
    end
  end

  assign toggle_change = toggle_sync ^ toggle_seen_q;

  // Phase tracking
  // b_edge_q is high in each cycle that ends at a B edge. Until the toggle has
  // shown one full period it follows the toggle, and from then on it runs
  // free and the toggle is checked against it.
  logic phase_lock_q;
  logic b_edge_q;
  logic phase_mismatch;
  logic phase_error_q;
  logic lock_wait_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_lock_q <= 1'b0;
    end else if (toggle_change && !toggle_change_d1_q && toggle_change_d2_q) begin
      phase_lock_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_edge_q <= 1'b0;
    end else if (phase_lock_q) begin
      b_edge_q <= ~b_edge_q;
    end else begin
      b_edge_q <= toggle_change;
    end
  end

  assign phase_mismatch = phase_lock_q && (toggle_change == b_edge_q);

  // Held from the first wrong cycle until a toggle is seen in its place again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_error_q <= 1'b0;
    end else if (phase_mismatch || lock_wait_error) begin
      phase_error_q <= 1'b1;
    end else if (toggle_change) begin
      phase_error_q <= 1'b0;
    end
  end

  // State machine
  // Every decode reads state_decode, which is all zero unless state_q is
  // one-hot, so a second hot bit can never open the gates as FUNCTIONAL.
  occ_state_e                          state_q;
  occ_state_e                          state_d;
  logic       [$bits(occ_state_e)-1:0] state_decode;
  logic                                state_onehot;
  logic       [       OFF_COUNT_W-1:0] off_count_q;
  logic                                off_done;
  logic                                stop_request;
  logic                                capture_accept;
  logic                                train_last;
  logic       [           TRAIN_W-1:0] train_a_q;
  logic       [           TRAIN_W-1:0] train_b_q;

  assign state_onehot    = (state_q != '0) && ((state_q & (state_q - 1'b1)) == '0);
  assign state_decode    = state_onehot ? state_q : '0;
  assign off_done        = (off_count_q == OFF_COUNT_W'(OFF_CYCLES - 1));
  assign stop_request    = seq_occ_ctrl.stop || !seq_occ_ctrl.run;
  assign capture_accept  = state_decode[TestBit] && seq_occ_ctrl.capture && !stop_request;
  assign train_last      = ((train_a_q | train_b_q) >> 1) == '0;

  // A takeover that finds no running toggle cannot place B pulses
  assign lock_wait_error = state_decode[ToTestBit] && off_done && !phase_lock_q;

  always_comb begin
    state_d = state_q;
    case (1'b1)
      state_decode[FunctionalBit]: begin
        if (isol_occ_ctrl.takeover) begin
          state_d = OCC_TO_TEST;
        end
      end

      state_decode[ToTestBit]: begin
        if (isol_occ_ctrl.handback) begin
          state_d = OCC_TO_FUNC;
        end else if (off_done && phase_lock_q) begin
          state_d = OCC_TEST;
        end
      end

      state_decode[TestBit]: begin
        if (isol_occ_ctrl.handback) begin
          state_d = OCC_TO_FUNC;
        end else if (capture_accept) begin
          state_d = OCC_CAPTURE;
        end
      end

      state_decode[CaptureBit]: begin
        if (isol_occ_ctrl.handback) begin
          state_d = OCC_TO_FUNC;
        end else if (stop_request || train_last) begin
          state_d = OCC_TEST;
        end
      end

      state_decode[ToFuncBit]: begin
        if (off_done) begin
          state_d = OCC_FUNCTIONAL;
        end
      end

      // Halted after a broken encoding, the gates stay closed until the
      // isolation unit orders the handback after the reset acknowledge
      state_decode[HaltBit]: begin
        if (isol_occ_ctrl.handback) begin
          state_d = OCC_TO_FUNC;
        end
      end

      default: begin
        state_d = OCC_HALT;
      end
    endcase

    if (guard_isol_force.force_safe) begin
      state_d = OCC_HALT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= OCC_FUNCTIONAL;
    end else begin
      state_q <= state_d;
    end
  end

  // Handover off time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_count_q <= '0;
    end else if (state_d != state_q) begin
      off_count_q <= '0;
    end else if ((state_decode[ToTestBit] || state_decode[ToFuncBit]) && !off_done) begin
      off_count_q <= off_count_q + 1'b1;
    end
  end

  // Capture train placement
  // Bit n of a train is a pulse n+2 edges after the edge that accepts the
  // capture strobe. In that cycle b_edge_q also tells whether offset 0 is a
  // B edge, so B pulses are placed on the B edges only.
  logic [TRAIN_W-1:0] train_a_d;
  logic [TRAIN_W-1:0] train_b_d;

  always_comb begin
    logic     [OFFSET_W-1:0] start_a;
    logic     [OFFSET_W-1:0] start_b;
    logic     [OFFSET_W-1:0] last_a;
    logic     [OFFSET_W-1:0] last_b;
    cap_cfg_t                setting;
    logic                    first_not_b;
    logic                    b_round_up;

    setting     = seq_occ_ctrl.capture_cfg;
    first_not_b = ~b_edge_q;
    b_round_up  = setting.stagger[0] ^ first_not_b;
    if (setting.b_first) begin
      start_b = OFFSET_W'(first_not_b);
      start_a = start_b + OFFSET_W'(setting.stagger);
    end else begin
      start_a = '0;
      start_b = OFFSET_W'(setting.stagger) + OFFSET_W'(b_round_up);
    end
    last_a = start_a + OFFSET_W'(setting.pulses_a_m1);
    last_b = start_b + OFFSET_W'({setting.pulses_b_m1, 1'b0});

    for (int unsigned bit_index = 0; bit_index < TRAIN_W; bit_index++) begin
      train_a_d[bit_index] = (OFFSET_W'(bit_index) >= start_a) && (OFFSET_W'(bit_index) <= last_a);
      train_b_d[bit_index] = (OFFSET_W'(bit_index) >= start_b)
          && (OFFSET_W'(bit_index) <= last_b) && (bit_index[0] == start_b[0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_a_q <= '0;
      train_b_q <= '0;
    end else if (capture_accept) begin
      train_a_q <= train_a_d;
      train_b_q <= train_b_d;
    end else if (!state_decode[CaptureBit] || stop_request || isol_occ_ctrl.handback) begin
      train_a_q <= '0;
      train_b_q <= '0;
    end else begin
      train_a_q <= train_a_q >> 1;
      train_b_q <= train_b_q >> 1;
    end
  end

  // Pulses wanted at the edge after next
  logic shift_fire;
  logic capture_a_fire;
  logic capture_b_fire;
  logic test_ok;

  assign test_ok        = !guard_isol_force.force_safe && !isol_occ_ctrl.handback && !stop_request;
  assign shift_fire     = test_ok && state_decode[TestBit] && seq_occ_ctrl.shift && !b_edge_q;
  assign capture_a_fire = test_ok && state_decode[CaptureBit] && train_a_q[0];
  assign capture_b_fire = test_ok && state_decode[CaptureBit] && train_b_q[0];

  // Gate enables
  // Each enable flop changes only at a clk rising edge. The clk_b gate latch
  // is open while clk_b is low, which is the clk cycle ending at a B edge, so
  // its enable always settles a full clk cycle before the edge it controls.
  logic gate_a_enable_q;
  logic gate_b_enable_q;
  logic functional_d;

  assign functional_d = state_d[FunctionalBit];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_a_enable_q <= 1'b1;
      gate_b_enable_q <= 1'b1;
    end else begin
      gate_a_enable_q <= !guard_isol_force.force_safe
          && (functional_d || shift_fire || capture_a_fire);
      gate_b_enable_q <= !guard_isol_force.force_safe
          && (functional_d || shift_fire || capture_b_fire);
    end
  end

  uvl_clock_gate u_gate_a (
      .clk        (clk),
      .enable     (gate_a_enable_q),
      .test_enable(1'b0),
      .gated_clk  (part_clk_a)
  );

  uvl_clock_gate u_gate_b (
      .clk        (clk_b),
      .enable     (gate_b_enable_q),
      .test_enable(1'b0),
      .gated_clk  (part_clk_b)
  );

  // Test-point mode
  // High only in the test states, so it rises after the takeover's off time
  // and falls with the first handback cycle, before any functional edge.
  // force_safe already sends state_d to HALT. We repeat it here so that one
  // fault in the next-state logic cannot keep tp_mode high in the safe state.
  logic tp_mode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_mode_q <= 1'b0;
    end else begin
      tp_mode_q <= !guard_isol_force.force_safe
          && ((state_d == OCC_TEST) || (state_d == OCC_CAPTURE));
    end
  end

  assign tp_mode = tp_mode_q;

  // Events and status
  logic shift_pulse_q;
  logic capture_pulse_a_q;
  logic capture_pulse_b_q;
  logic capture_start_q;
  logic capture_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_pulse_q     <= 1'b0;
      capture_pulse_a_q <= 1'b0;
      capture_pulse_b_q <= 1'b0;
      capture_start_q   <= 1'b0;
      capture_done_q    <= 1'b0;
    end else begin
      shift_pulse_q <= shift_fire;
      capture_pulse_a_q <= capture_a_fire;
      capture_pulse_b_q <= capture_b_fire;
      capture_start_q <= capture_accept && !guard_isol_force.force_safe && !isol_occ_ctrl.handback;
      capture_done_q <= state_decode[CaptureBit] && state_d[TestBit];
    end
  end

  always_comb begin
    occ_seq_status                    = '0;
    occ_seq_status.capture_busy       = state_decode[CaptureBit];
    occ_seq_status.capture_done       = capture_done_q;
    occ_seq_status.test_clocks        = state_decode[TestBit] | state_decode[CaptureBit];
    occ_seq_status.b_edge             = b_edge_q;

    occ_isol_status                   = '0;
    occ_isol_status.test_clocks       = state_decode[TestBit] | state_decode[CaptureBit];
    occ_isol_status.functional_clocks = state_decode[FunctionalBit];

    occ_guard_events                  = '0;
    occ_guard_events.shift_pulse      = shift_pulse_q;
    occ_guard_events.capture_pulse_a  = capture_pulse_a_q;
    occ_guard_events.capture_pulse_b  = capture_pulse_b_q;
    occ_guard_events.capture_start    = capture_start_q;
    occ_guard_events.phase_error      = phase_error_q;
  end

  assign occ_guard_state = state_q;

endmodule
