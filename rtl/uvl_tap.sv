// IEEE 1149.1 TAP with the IDCODE, BYPASS and REG_ACCESS data registers
//
// Everything here runs on tck and is reset by trst_n. The controller and the
// instruction register pick one data register, which captures and shifts on
// rising edges. tap_tdo and tap_tdo_en leave from falling-edge flops, so the
// tester samples them on the next rising edge. The controller is held in
// Test-Logic-Reset by a reset synchronizer for the first two rising edges after
// trst_n rises.
module uvl_tap
  import uvl_pkg::*;
  import uvl_tap_pkg::*;
(
    input  logic tck,
    input  logic trst_n,
    input  logic tap_tms,
    input  logic tap_tdi,
    output logic tap_tdo,
    output logic tap_tdo_en,

    // REG_ACCESS handshake to clk
    output logic            tap_handshake_req_valid,
    output tap_access_req_t tap_handshake_req,
    input  logic            handshake_tap_busy,
    input  tap_access_rsp_t handshake_tap_rsp
);

  localparam int unsigned CtrlResetStages = 2;

  logic                           trst_ctrl_released;
  tap_state_e                     tap_state;
  tap_strobe_t                    tap_strobe;
  tap_select_t                    ir_select;
  logic                           ir_tdo;
  logic                           access_tdo;
  logic        [TAP_IDCODE_W-1:0] idcode_shift_q;
  logic                           bypass_q;
  logic                           dr_tdo;
  logic                           tdo_d;
  logic                           tdo_en_d;
  logic                           tdo_q;
  logic                           tdo_en_q;

  uvl_reset_sync #(
      .STAGES(CtrlResetStages)
  ) u_ctrl_rst_sync (
      .clk        (tck),
      .async_rst_n(trst_n),
      .sync_rst_n (trst_ctrl_released)
  );

  uvl_tap_ctrl u_ctrl (
      .tck               (tck),
      .trst_n            (trst_n),
      .trst_ctrl_released(trst_ctrl_released),
      .tap_tms           (tap_tms),
      .tap_state         (tap_state),
      .tap_strobe        (tap_strobe)
  );

  uvl_tap_ir u_ir (
      .tck       (tck),
      .trst_n    (trst_n),
      .tap_tdi   (tap_tdi),
      .tap_strobe(tap_strobe),
      .ir_tdo    (ir_tdo),
      .ir_select (ir_select)
  );

  uvl_tap_access u_access_dr (
      .tck                       (tck),
      .trst_n                    (trst_n),
      .tap_tdi                   (tap_tdi),
      .tap_strobe                (tap_strobe),
      .ir_access_select          (ir_select.reg_access),
      .access_tdo                (access_tdo),
      .access_handshake_req_valid(tap_handshake_req_valid),
      .access_handshake_req      (tap_handshake_req),
      .handshake_access_busy     (handshake_tap_busy),
      .handshake_access_rsp      (handshake_tap_rsp)
  );

  // IDCODE
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      idcode_shift_q <= TAP_IDCODE;
    end else if (tap_strobe.capture_dr && ir_select.idcode) begin
      idcode_shift_q <= TAP_IDCODE;
    end else if (tap_strobe.shift_dr && ir_select.idcode) begin
      idcode_shift_q <= {tap_tdi, idcode_shift_q[TAP_IDCODE_W-1:1]};
    end
  end

  // BYPASS
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      bypass_q <= 1'b0;
    end else if (tap_strobe.capture_dr && ir_select.bypass) begin
      bypass_q <= 1'b0;
    end else if (tap_strobe.shift_dr && ir_select.bypass) begin
      bypass_q <= tap_tdi;
    end
  end

  // Output stage on the falling edge
  always_comb begin
    unique case (1'b1)
      ir_select.idcode:     dr_tdo = idcode_shift_q[0];
      ir_select.reg_access: dr_tdo = access_tdo;
      default:              dr_tdo = bypass_q;
    endcase
  end

  assign tdo_en_d = (tap_state == TAP_SHIFT_IR) || (tap_state == TAP_SHIFT_DR);
  assign tdo_d    = tap_strobe.shift_ir ? ir_tdo : (tap_strobe.shift_dr && dr_tdo);

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo_q    <= 1'b0;
      tdo_en_q <= 1'b0;
    end else begin
      tdo_q    <= tdo_d;
      tdo_en_q <= tdo_en_d;
    end
  end

  assign tap_tdo    = tdo_q;
  assign tap_tdo_en = tdo_en_q;

endmodule
