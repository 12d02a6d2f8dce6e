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

  // REG_ACCESS requests, one in flight
  a_req_on_update :
  assert property (@(posedge tck) disable iff (!trst_n)
      tap_handshake_req_valid |-> (tap_state == TAP_UPDATE_DR) && ir_select.reg_access);

  a_req_only_when_idle :
  assert property (@(posedge tck) disable iff (!trst_n)
      tap_handshake_req_valid |-> !handshake_tap_busy);

  // A request is in flight from the next edge on. The flag has an
  // asynchronous reset, so a trst_n pulse between the two edges clears it.
  logic req_offered_q;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      req_offered_q <= 1'b0;
    end else begin
      req_offered_q <= tap_handshake_req_valid;
    end
  end

  a_req_taken :
  assert property (@(posedge tck) disable iff (!trst_n) req_offered_q |-> handshake_tap_busy);

endmodule
