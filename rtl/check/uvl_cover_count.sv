// Guard count cover points
module uvl_cover_count
  import uvl_pkg::*;
#(
    parameter int unsigned INTERVAL_COUNT_W = INTERVAL_W + 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        count_index_bad,
    input logic [      INTERVAL_W-1:0] count_record_index_q,
    input logic [INTERVAL_COUNT_W-1:0] count_commits_q
);

  // A stuck top index bit repeats records 0 to 7 from the ninth interval on
  c_index_repeat :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_index_bad && (count_commits_q == INTERVAL_COUNT_W'(8)) && (count_record_index_q == '0));

endmodule
