// TAP handshake cover points
module uvl_cover_handshake (
    input logic clk,
    input logic rst_n,
    input logic clk_tck_req_level_sync,
    input logic clk_req_seen_q,
    input logic clk_exec_q,
    input logic clk_tck_rsp_stale_q
);

  // A request that was high when rst_n was released is answered as stale
  c_request_through_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      clk_tck_req_level_sync && clk_req_seen_q && !clk_exec_q && clk_tck_rsp_stale_q);

endmodule
