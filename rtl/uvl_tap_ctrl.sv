// IEEE 1149.1 TAP controller
//
// The 16-state machine steps on every rising tck edge from tap_tms. trst_n
// puts it in Test-Logic-Reset asynchronously, and it stays there until the
// synchronized release, which comes two rising edges after trst_n rises. Five
// edges with tap_tms high reach the same state from anywhere. The strobes name
// the current state, so the registers act on the rising edge that leaves it.
module uvl_tap_ctrl
  import uvl_tap_pkg::*;
(
    input  logic        tck,
    input  logic        trst_n,
    input  logic        trst_ctrl_released,
    input  logic        tap_tms,
    output tap_state_e  tap_state,
    output tap_strobe_t tap_strobe
);

  tap_state_e tap_state_q;
  tap_state_e tap_state_d;

  // Next state
  always_comb begin
    unique case (tap_state_q)
      TAP_TEST_LOGIC_RESET: tap_state_d = tap_tms ? TAP_TEST_LOGIC_RESET : TAP_RUN_IDLE;
      TAP_RUN_IDLE:         tap_state_d = tap_tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
      TAP_SELECT_DR:        tap_state_d = tap_tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       tap_state_d = tap_tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         tap_state_d = tap_tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         tap_state_d = tap_tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         tap_state_d = tap_tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         tap_state_d = tap_tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        tap_state_d = tap_tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
      TAP_SELECT_IR:        tap_state_d = tap_tms ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       tap_state_d = tap_tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         tap_state_d = tap_tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         tap_state_d = tap_tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         tap_state_d = tap_tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         tap_state_d = tap_tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        tap_state_d = tap_tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
      default:              tap_state_d = TAP_TEST_LOGIC_RESET;
    endcase
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_state_q <= TAP_TEST_LOGIC_RESET;
    end else if (!trst_ctrl_released) begin
      tap_state_q <= TAP_TEST_LOGIC_RESET;
    end else begin
      tap_state_q <= tap_state_d;
    end
  end

  // State strobes
  assign tap_strobe.reset      = tap_state_q == TAP_TEST_LOGIC_RESET;
  assign tap_strobe.capture_ir = tap_state_q == TAP_CAPTURE_IR;
  assign tap_strobe.shift_ir   = tap_state_q == TAP_SHIFT_IR;
  assign tap_strobe.update_ir  = tap_state_q == TAP_UPDATE_IR;
  assign tap_strobe.capture_dr = tap_state_q == TAP_CAPTURE_DR;
  assign tap_strobe.shift_dr   = tap_state_q == TAP_SHIFT_DR;
  assign tap_strobe.update_dr  = tap_state_q == TAP_UPDATE_DR;

  assign tap_state             = tap_state_q;

endmodule
