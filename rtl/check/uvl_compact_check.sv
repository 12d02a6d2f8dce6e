// Compactor checks
module uvl_compact_check
  import uvl_pkg::*;
// Checkers take whole bundles and read only some fields
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                             clk,
    input logic                             rst_n,
    input seq_unload_t                      seq_unload_tag,
    input seq_tester_t                      seq_tester_frame,
    input logic                             mode_mfg,
    input compact_misr_t                    compact_misr_data,
    input compact_diag_t                    compact_diag_parity,
    input logic          [NUM_CHANNELS-1:0] tester_so
);
  /* verilator lint_on UNUSEDSIGNAL */

  // Table size
  if (uvl_table_pkg::TABLE_CHAINS != NUM_CHAINS) begin : g_table_rows
    $error("compactor table has %0d rows for %0d chains", uvl_table_pkg::TABLE_CHAINS, NUM_CHAINS);
  end

  localparam int unsigned COMPACT_LATENCY = 2;

  // Longest time a tester value or sync word can still be on its way or shown
  localparam int unsigned TESTER_DRAIN = 16;
  localparam int unsigned DrainW = $clog2(TESTER_DRAIN + 1);

  a_sample_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {seq_unload_tag.sample, seq_tester_frame.sync}
  ));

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

  // Group parities ride with the MISR word, and since every column has odd
  // weight both fold the same masked bits to the same overall parity
  a_parity_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      compact_diag_parity.valid == compact_misr_data.valid &&
      (!compact_diag_parity.valid || compact_diag_parity.tag == compact_misr_data.tag));

  a_parity_matches_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      compact_diag_parity.valid |-> (^compact_diag_parity.parity) == (^compact_misr_data.data));

  a_word_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      compact_misr_data.valid |-> compact_misr_data.parity == (^compact_misr_data.data));

  a_tag_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      compact_misr_data.tag_parity == (^compact_misr_data.tag));

  // Parity checks of the pipeline, never raised in a legal run
  a_check_error_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(compact_misr_data.check_error));

  // Only the rise is reported, so a forced fault leaves one message
  a_no_check_error :
  assert property (@(posedge clk) disable iff (!rst_n) !$rose(compact_misr_data.check_error));

  a_check_error_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      compact_misr_data.check_error |=> compact_misr_data.check_error);

  // Tester framing
  a_sync_only_mfg :
  assert property (@(posedge clk) disable iff (!rst_n) seq_tester_frame.sync |-> mode_mfg);

  logic [DrainW-1:0] bist_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bist_cycles_q <= '0;
    end else if (mode_mfg) begin
      bist_cycles_q <= '0;
    end else if (bist_cycles_q != DrainW'(TESTER_DRAIN)) begin
      bist_cycles_q <= bist_cycles_q + 1'b1;
    end
  end

  a_tester_quiet_bist :
  assert property (@(posedge clk) disable iff (!rst_n)
      bist_cycles_q == DrainW'(TESTER_DRAIN) |-> tester_so == '0);

endmodule
