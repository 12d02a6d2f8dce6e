// TAP controller, output stage and REG_ACCESS request checks
module uvl_tap_check
  import uvl_tap_pkg::*;
(
    input logic        tck,
    input logic        trst_n,
    input logic        tap_tms,
    input logic        tap_tdo,
    input logic        tap_tdo_en,
    input tap_state_e  tap_state,
    // Only the data register strobes are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input tap_strobe_t tap_strobe,
    /* verilator lint_on UNUSEDSIGNAL */
    input tap_select_t ir_select,
    input logic        tap_handshake_req_valid,
    input logic        handshake_tap_busy
);

  localparam int unsigned TmsResetEdges = 5;

  // Consecutive rising edges with tap_tms high
  logic [2:0] tms_high_count_q;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tms_high_count_q <= '0;
    end else if (!tap_tms) begin
      tms_high_count_q <= '0;
    end else if (tms_high_count_q != 3'(TmsResetEdges)) begin
      tms_high_count_q <= tms_high_count_q + 1'b1;
    end
  end

  // Controller
  a_tms_reset :
  assert property (@(posedge tck) disable iff (!trst_n)
      tms_high_count_q == 3'(TmsResetEdges) |-> tap_state == TAP_TEST_LOGIC_RESET);

  // Test-Logic-Reset for the first two rising edges after trst_n
  localparam int unsigned ResetHoldEdges = 2;

  logic [1:0] edges_after_reset_q;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      edges_after_reset_q <= '0;
    end else if (edges_after_reset_q != 2'(ResetHoldEdges + 1)) begin
      edges_after_reset_q <= edges_after_reset_q + 1'b1;
    end
  end

  a_reset_hold :
  assert property (@(negedge tck) disable iff (!trst_n)
      edges_after_reset_q <= 2'(ResetHoldEdges) |-> tap_state == TAP_TEST_LOGIC_RESET);

  a_one_register :
  assert property (@(posedge tck) disable iff (!trst_n) $onehot(
      {ir_select.idcode, ir_select.reg_access, ir_select.bypass}
  ));

  // Output stage, as it stands after the falling edge
  a_tdo_en_in_shift :
  assert property (@(posedge tck) disable iff (!trst_n)
      tap_tdo_en == ((tap_state == TAP_SHIFT_IR) || (tap_state == TAP_SHIFT_DR)));

  a_tdo_quiet :
  assert property (@(posedge tck) disable iff (!trst_n) !tap_tdo_en |-> !tap_tdo);

  // REG_ACCESS requests, offered in Update-DR and taken on its falling edge
  a_req_on_update :
  assert property (@(negedge tck) disable iff (!trst_n)
      tap_handshake_req_valid |-> (tap_state == TAP_UPDATE_DR) && ir_select.reg_access);

  a_req_only_when_idle :
  assert property (@(negedge tck) disable iff (!trst_n)
      tap_handshake_req_valid |-> !handshake_tap_busy);

  a_req_taken :
  assert property (@(posedge tck) disable iff (!trst_n)
      tap_handshake_req_valid |-> handshake_tap_busy);

  // Poll rule: an update starts an access exactly when the Capture-DR of its
  // own scan showed BUSY 0
  logic capture_busy_q;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      capture_busy_q <= 1'b0;
    end else if (tap_strobe.capture_dr && ir_select.reg_access) begin
      capture_busy_q <= handshake_tap_busy;
    end
  end

  a_update_follows_poll :
  assert property (@(negedge tck) disable iff (!trst_n)
      tap_strobe.update_dr && ir_select.reg_access |-> tap_handshake_req_valid == !capture_busy_q);

  // Request spacing that the handshake proof assumes: the two rising edges
  // before the update saw BUSY low, and at least seven rising edges passed
  // since trst_n (two held in Test-Logic-Reset, then the shortest path)
  localparam int unsigned RequestAfterReset = 7;

  logic [1:0] idle_edges_q;
  logic [2:0] edges_since_reset_q;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      idle_edges_q        <= '0;
      edges_since_reset_q <= '0;
    end else begin
      idle_edges_q <= {idle_edges_q[0], !handshake_tap_busy};
      if (edges_since_reset_q != 3'(RequestAfterReset)) begin
        edges_since_reset_q <= edges_since_reset_q + 1'b1;
      end
    end
  end

  a_req_spacing :
  assert property (@(negedge tck) disable iff (!trst_n)
      tap_handshake_req_valid |-> idle_edges_q == 2'b11
      && edges_since_reset_q == 3'(RequestAfterReset));

endmodule
