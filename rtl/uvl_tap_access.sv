// REG_ACCESS test data register
//
// Capture-DR loads the answer of the last completed access with its status,
// and Update-DR hands the shifted request to the handshake, which launches it
// on the falling edge in Update-DR. The update starts the access only if the
// Capture-DR of the same scan showed BUSY 0, and otherwise sets OVERRUN, so a
// scan that polls BUSY never replaces the answer that it waits for.
module uvl_tap_access
  import uvl_pkg::*;
  import uvl_tap_pkg::*;
(
    input  logic        tck,
    input  logic        trst_n,
    input  logic        tap_tdi,
    // Only the data register strobes are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tap_strobe_t tap_strobe,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        ir_access_select,
    output logic        access_tdo,

    // Handshake to clk
    output logic            access_handshake_req_valid,
    output tap_access_req_t access_handshake_req,
    input  logic            handshake_access_busy,
    input  tap_access_rsp_t handshake_access_rsp
);

  localparam int unsigned StatusPad = TAP_ACCESS_W - APB_DATA_W - 3;

  logic [TAP_ACCESS_W-1:0] access_shift_q;
  logic [TAP_ACCESS_W-1:0] access_capture;
  logic                    access_overrun_q;
  logic                    access_poll_busy_q;
  logic                    access_capture_en;
  logic                    access_shift_en;
  logic                    access_update_en;

  assign access_capture_en = tap_strobe.capture_dr && ir_access_select;
  assign access_shift_en = tap_strobe.shift_dr && ir_access_select;
  assign access_update_en = tap_strobe.update_dr && ir_access_select;

  // Captured status word
  assign access_capture = {
    StatusPad'(0),
    access_overrun_q,
    handshake_access_busy,
    handshake_access_rsp.error,
    handshake_access_rsp.rdata
  };

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      access_shift_q <= '0;
    end else if (access_capture_en) begin
      access_shift_q <= access_capture;
    end else if (access_shift_en) begin
      access_shift_q <= {tap_tdi, access_shift_q[TAP_ACCESS_W-1:1]};
    end
  end

  // BUSY as this scan captured it
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      access_poll_busy_q <= 1'b0;
    end else if (access_capture_en) begin
      access_poll_busy_q <= handshake_access_busy;
    end
  end

  // Overrun, cleared by the capture that reports it
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      access_overrun_q <= 1'b0;
    end else if (access_capture_en) begin
      access_overrun_q <= 1'b0;
    end else if (access_update_en && access_poll_busy_q) begin
      access_overrun_q <= 1'b1;
    end
  end

  // Request, held through Update-DR and taken on its falling edge
  assign access_handshake_req_valid = access_update_en && !access_poll_busy_q;
  assign access_handshake_req       = tap_access_req_t'(access_shift_q);
  assign access_tdo                 = access_shift_q[0];

endmodule
