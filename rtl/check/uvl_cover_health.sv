// Guard health and count cover points
module uvl_cover_health
  import uvl_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] health_onehot_ok,
    input logic       health_prpg_parity_diff_q,
    input logic       health_misr_parity_q
);

  // Upsets seen by the health checks, one per checked unit
  c_upset_seq :
  cover property (@(posedge clk) disable iff (!rst_n) !health_onehot_ok[0]);
  c_upset_occ :
  cover property (@(posedge clk) disable iff (!rst_n) !health_onehot_ok[1]);
  c_upset_isol :
  cover property (@(posedge clk) disable iff (!rst_n) !health_onehot_ok[2]);
  c_upset_store :
  cover property (@(posedge clk) disable iff (!rst_n) !health_onehot_ok[3]);
  c_upset_prpg :
  cover property (@(posedge clk) disable iff (!rst_n) health_prpg_parity_diff_q);
  c_upset_misr :
  cover property (@(posedge clk) disable iff (!rst_n) health_misr_parity_q);

endmodule
