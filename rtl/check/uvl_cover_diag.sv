// Diagnostics cover points
module uvl_cover_diag
  import uvl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic diag_push,
    input logic diag_pop,
    input logic diag_drop,
    input logic diag_fifo_full,
    input logic diag_result_valid_q1,
    input logic diag_result_last_q1,
    input logic diag_result_fail_q1,
    input logic diag_rerun_fail_before
);

  // Fail FIFO full
  c_fifo_drop :
  cover property (@(posedge clk) disable iff (!rst_n) diag_drop);
  c_fifo_full_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) diag_push && diag_fifo_full && diag_pop);

  // Re-run ends
  c_rerun_clean :
  cover property (@(posedge clk) disable iff (!rst_n)
      diag_result_valid_q1 && diag_result_last_q1 && !diag_rerun_fail_before
      && !diag_result_fail_q1);
  c_rerun_failing :
  cover property (@(posedge clk) disable iff (!rst_n)
      diag_result_valid_q1 && diag_result_last_q1 && (diag_rerun_fail_before
      || diag_result_fail_q1));

endmodule
