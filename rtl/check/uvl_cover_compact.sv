// Compactor parity check cover points
module uvl_cover_compact (
    input logic clk,
    input logic rst_n,
    input logic mode_mfg,
    input logic compact_chain_error_s0,
    input logic compact_tag_error_s0,
    input logic compact_word_error_s1,
    input logic compact_tag_error_s1,
    input logic compact_tester_error_s2,
    input logic compact_delay_error,
    input logic compact_tester_so_error
);

  // Each check raised in a BIST run
  c_chain_error_s0_bist :
  cover property (@(posedge clk) disable iff (!rst_n) compact_chain_error_s0 && !mode_mfg);
  c_tag_error_s0_bist :
  cover property (@(posedge clk) disable iff (!rst_n) compact_tag_error_s0 && !mode_mfg);
  c_word_error_s1_bist :
  cover property (@(posedge clk) disable iff (!rst_n) compact_word_error_s1 && !mode_mfg);
  c_tag_error_s1_bist :
  cover property (@(posedge clk) disable iff (!rst_n) compact_tag_error_s1 && !mode_mfg);
  c_tester_error_s2_bist :
  cover property (@(posedge clk) disable iff (!rst_n) compact_tester_error_s2 && !mode_mfg);
  c_delay_error_bist :
  cover property (@(posedge clk) disable iff (!rst_n) compact_delay_error && !mode_mfg);
  c_tester_so_error_bist :
  cover property (@(posedge clk) disable iff (!rst_n) compact_tester_so_error && !mode_mfg);

  // Each check raised in a manufacturing run
  c_chain_error_s0_mfg :
  cover property (@(posedge clk) disable iff (!rst_n) compact_chain_error_s0 && mode_mfg);
  c_tag_error_s0_mfg :
  cover property (@(posedge clk) disable iff (!rst_n) compact_tag_error_s0 && mode_mfg);
  c_word_error_s1_mfg :
  cover property (@(posedge clk) disable iff (!rst_n) compact_word_error_s1 && mode_mfg);
  c_tag_error_s1_mfg :
  cover property (@(posedge clk) disable iff (!rst_n) compact_tag_error_s1 && mode_mfg);
  c_tester_error_s2_mfg :
  cover property (@(posedge clk) disable iff (!rst_n) compact_tester_error_s2 && mode_mfg);
  c_delay_error_mfg :
  cover property (@(posedge clk) disable iff (!rst_n) compact_delay_error && mode_mfg);
  c_tester_so_error_mfg :
  cover property (@(posedge clk) disable iff (!rst_n) compact_tester_so_error && mode_mfg);

endmodule
