// Compactor checks
module uvl_compact_check
  import uvl_pkg::*;
// Checkers take whole bundles and read only some fields
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                             clk,
    input logic                             rst_n,
    input seq_unload_t                      seq_unload_tag,
    input compact_misr_t                    compact_misr_data,
    input logic          [NUM_CHANNELS-1:0] tester_so
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned COMPACT_LATENCY = 2;

  a_sample_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(seq_unload_tag.sample));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(compact_misr_data.valid));

  a_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) compact_misr_data.valid |-> !$isunknown(
      compact_misr_data.tag
  ));

  // Valid and tag travel together
  a_valid_follows_sample :
  assert property (@(posedge clk) disable iff (!rst_n) compact_misr_data.valid |-> $past(
      seq_unload_tag.sample, COMPACT_LATENCY
  ));

  a_sample_reaches_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_unload_tag.sample |-> ##COMPACT_LATENCY compact_misr_data.valid);

  a_tag_travels :
  assert property (@(posedge clk) disable iff (!rst_n)
      compact_misr_data.valid |-> compact_misr_data.tag == $past(
      seq_unload_tag.tag, COMPACT_LATENCY
  ));

  // Tester outputs quiet without valid unload data
  a_tester_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(compact_misr_data.valid && compact_misr_data.tag.unload_valid) |=> tester_so == '0);

endmodule
