// TAP instruction register and data register select
module uvl_tap_ir
  import uvl_tap_pkg::*;
(
    input  logic        tck,
    input  logic        trst_n,
    input  logic        tap_tdi,
    // Only the instruction strobes are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tap_strobe_t tap_strobe,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        ir_tdo,
    output tap_select_t ir_select
);

  logic [TAP_IR_W-1:0] ir_shift_q;
  logic [TAP_IR_W-1:0] ir_instr_q;

  // Shift stage
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_shift_q <= TAP_IR_CAPTURE;
    end else if (tap_strobe.capture_ir) begin
      ir_shift_q <= TAP_IR_CAPTURE;
    end else if (tap_strobe.shift_ir) begin
      ir_shift_q <= {tap_tdi, ir_shift_q[TAP_IR_W-1:1]};
    end
  end

  // Instruction, IDCODE after reset
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_instr_q <= TAP_INSTR_IDCODE;
    end else if (tap_strobe.reset) begin
      ir_instr_q <= TAP_INSTR_IDCODE;
    end else if (tap_strobe.update_ir) begin
      ir_instr_q <= ir_shift_q;
    end
  end

  assign ir_tdo               = ir_shift_q[0];
  assign ir_select.idcode     = ir_instr_q == TAP_INSTR_IDCODE;
  assign ir_select.reg_access = ir_instr_q == TAP_INSTR_REG_ACCESS;
  assign ir_select.bypass     = !ir_select.idcode && !ir_select.reg_access;

endmodule
