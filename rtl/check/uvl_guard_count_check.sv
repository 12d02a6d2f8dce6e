// Deterministic slots of the guard's own count
module uvl_guard_count_check
  import uvl_pkg::*;
#(
    parameter int unsigned PATTERN_COUNT_W = PATTERN_W + 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       count_topup_q,
    input logic                       count_window_done,
    input logic [PATTERN_COUNT_W-1:0] count_captures_q,
    input logic [PATTERN_COUNT_W-1:0] count_det_patterns,
    input logic                       count_next_det
);

  // After the last shift of window D-1 the next slot belongs to the tail
  a_no_slot_after_last_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_window_done && (count_captures_q + 1'b1 >= count_det_patterns) |-> !count_next_det);

  // Inside a deterministic window every next slot is deterministic
  a_slot_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_topup_q && !count_window_done && (count_captures_q < count_det_patterns) |->
      count_next_det);

endmodule
