// FIFO storage checks
module uvl_fifo_check #(
    parameter int unsigned DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       fifo_push,
    input logic                       fifo_pop,
    input logic                       fifo_clear,
    input logic                       fifo_push_taken,
    input logic                       fifo_pop_taken,
    input logic [$clog2(DEPTH+1)-1:0] fifo_count,
    input logic                       fifo_full,
    input logic                       fifo_head_valid
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // The user gates both requests
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push && fifo_full |-> fifo_pop);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_head_valid);

  // Count
  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= COUNT_W'(DEPTH));

  a_count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_clear |=> fifo_count == $past(
      fifo_count
  ) + COUNT_W'($past(
      fifo_push_taken
  )) - COUNT_W'($past(
      fifo_pop_taken
  )));

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_clear |=> fifo_count == '0);

  a_flags_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fifo_head_valid == (fifo_count != '0)) && (fifo_full == (fifo_count == COUNT_W'(DEPTH))));

endmodule
