// OCC cover points
module uvl_cover_occ
  import uvl_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    // Only the capture setting is read
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_occ_t   seq_occ_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input occ_state_e state_q,
    input logic       capture_accept,
    input logic       stop_request,
    input logic       capture_pulse_a_q,
    input logic       capture_pulse_b_q,
    input logic       train_last,
    input logic       tp_mode_q
);

  // Capture setting corners
  cap_cfg_t setting;
  logic     a1;
  logic     a4;
  logic     b1;
  logic     b4;
  logic     s0;
  logic     s6;
  logic     a_first;
  logic     b_first;

  assign setting = seq_occ_ctrl.capture_cfg;
  assign a1      = capture_accept && (setting.pulses_a_m1 == 2'd0);
  assign a4      = capture_accept && (setting.pulses_a_m1 == 2'd3);
  assign b1      = setting.pulses_b_m1 == 2'd0;
  assign b4      = setting.pulses_b_m1 == 2'd3;
  assign s0      = setting.stagger == 3'd0;
  assign s6      = setting.stagger == 3'd6;
  assign a_first = !setting.b_first;
  assign b_first = setting.b_first;

  c_capture_a1_b1_a_first_s0 :
  cover property (@(posedge clk) disable iff (!rst_n) a1 && b1 && a_first && s0);
  c_capture_a1_b1_a_first_s6 :
  cover property (@(posedge clk) disable iff (!rst_n) a1 && b1 && a_first && s6);
  c_capture_a1_b1_b_first_s0 :
  cover property (@(posedge clk) disable iff (!rst_n) a1 && b1 && b_first && s0);
  c_capture_a1_b1_b_first_s6 :
  cover property (@(posedge clk) disable iff (!rst_n) a1 && b1 && b_first && s6);
  c_capture_a1_b4_a_first_s0 :
  cover property (@(posedge clk) disable iff (!rst_n) a1 && b4 && a_first && s0);
  c_capture_a1_b4_a_first_s6 :
  cover property (@(posedge clk) disable iff (!rst_n) a1 && b4 && a_first && s6);
  c_capture_a1_b4_b_first_s0 :
  cover property (@(posedge clk) disable iff (!rst_n) a1 && b4 && b_first && s0);
  c_capture_a1_b4_b_first_s6 :
  cover property (@(posedge clk) disable iff (!rst_n) a1 && b4 && b_first && s6);
  c_capture_a4_b1_a_first_s0 :
  cover property (@(posedge clk) disable iff (!rst_n) a4 && b1 && a_first && s0);
  c_capture_a4_b1_a_first_s6 :
  cover property (@(posedge clk) disable iff (!rst_n) a4 && b1 && a_first && s6);
  c_capture_a4_b1_b_first_s0 :
  cover property (@(posedge clk) disable iff (!rst_n) a4 && b1 && b_first && s0);
  c_capture_a4_b1_b_first_s6 :
  cover property (@(posedge clk) disable iff (!rst_n) a4 && b1 && b_first && s6);
  c_capture_a4_b4_a_first_s0 :
  cover property (@(posedge clk) disable iff (!rst_n) a4 && b4 && a_first && s0);
  c_capture_a4_b4_a_first_s6 :
  cover property (@(posedge clk) disable iff (!rst_n) a4 && b4 && a_first && s6);
  c_capture_a4_b4_b_first_s0 :
  cover property (@(posedge clk) disable iff (!rst_n) a4 && b4 && b_first && s0);
  c_capture_a4_b4_b_first_s6 :
  cover property (@(posedge clk) disable iff (!rst_n) a4 && b4 && b_first && s6);

  // Stop between the launch and capture pulses
  // The flop marks a train that has given at least one pulse.
  logic launched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launched_q <= 1'b0;
    end else if (state_q != OCC_CAPTURE) begin
      launched_q <= 1'b0;
    end else if (capture_pulse_a_q || capture_pulse_b_q) begin
      launched_q <= 1'b1;
    end
  end

  c_stop_between_pulses :
  cover property (@(posedge clk) disable iff (!rst_n)
      (state_q == OCC_CAPTURE) && stop_request && launched_q && !train_last);

  // Test-point mode on after a takeover and off at the handback
  logic tp_mode_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_mode_past_q <= 1'b0;
    end else begin
      tp_mode_past_q <= tp_mode_q;
    end
  end

  c_tp_mode_on :
  cover property (@(posedge clk) disable iff (!rst_n) tp_mode_q && !tp_mode_past_q);
  c_tp_mode_off :
  cover property (@(posedge clk) disable iff (!rst_n) !tp_mode_q && tp_mode_past_q);

endmodule
