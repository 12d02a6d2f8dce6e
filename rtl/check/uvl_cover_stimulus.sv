// Low-toggle and capture-train check cover points
module uvl_cover_stimulus
  import uvl_pkg::*;
#(
    parameter int unsigned PULSE_COUNT_W = 3,
    parameter int unsigned OFFSET_W      = 5
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            toggle_mismatch,
    input logic     [NUM_CHAIN_GROUPS-1:0] toggle_hold_q1,
    input logic     [NUM_CHAIN_GROUPS-1:0] toggle_expected,
    input logic                            train_check,
    input logic     [   PULSE_COUNT_W-1:0] train_count_a_q,
    input logic     [   PULSE_COUNT_W-1:0] train_count_b_q,
    // The stagger is read through train_stagger
    /* verilator lint_off UNUSEDSIGNAL */
    input cap_cfg_t                        train_setting,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [        OFFSET_W-1:0] train_gap,
    input logic     [        OFFSET_W-1:0] train_stagger
);

  logic train_a_wrong;
  logic train_b_wrong;
  logic train_gap_wrong;
  logic train_b_late;

  assign train_a_wrong   = train_count_a_q != PULSE_COUNT_W'(train_setting.pulses_a_m1) + 1'b1;
  assign train_b_wrong   = train_count_b_q != PULSE_COUNT_W'(train_setting.pulses_b_m1) + 1'b1;
  assign train_b_late    = !train_setting.b_first && (train_gap == train_stagger + 1'b1);
  assign train_gap_wrong = (train_gap != train_stagger) && !train_b_late;

  // Held group set differs: a group held that should shift, and one missing
  c_toggle_extra_group :
  cover property (@(posedge clk) disable iff (!rst_n)
      toggle_mismatch && ((toggle_hold_q1 & ~toggle_expected) != '0));
  c_toggle_missing_group :
  cover property (@(posedge clk) disable iff (!rst_n)
      toggle_mismatch && ((toggle_expected & ~toggle_hold_q1) != '0));

  // Each train compare failing alone
  c_train_wrong_pulses_a :
  cover property (@(posedge clk) disable iff (!rst_n)
      train_check && train_a_wrong && !train_b_wrong && !train_gap_wrong);
  c_train_wrong_pulses_b :
  cover property (@(posedge clk) disable iff (!rst_n)
      train_check && train_b_wrong && !train_a_wrong && !train_gap_wrong);
  c_train_wrong_gap_a_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      train_check && train_gap_wrong && !train_a_wrong && !train_b_wrong
      && !train_setting.b_first);
  c_train_wrong_gap_b_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      train_check && train_gap_wrong && !train_a_wrong && !train_b_wrong
      && train_setting.b_first);

  // A B pulse one edge past the stagger of an A-first train, which passes
  c_train_b_late_passed :
  cover property (@(posedge clk) disable iff (!rst_n)
      train_check && train_b_late && !train_a_wrong && !train_b_wrong);

endmodule
