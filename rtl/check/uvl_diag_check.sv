// Diagnostics checks
module uvl_diag_check
  import uvl_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_t                                 access_unit_cmd,
    input misr_guard_t                          misr_guard_sig,
    input store_diag_t                          store_diag_word,
    input guard_diag_t                          guard_diag_ctrl,
    input diag_access_t                         diag_access_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 diag_compare,
    input logic                                 diag_push,
    input logic                                 diag_pop,
    input logic                                 diag_drop,
    input logic                                 diag_fifo_full,
    input logic                                 diag_result_valid_q1,
    input logic                                 diag_result_fail_q1,
    input logic         [      FAIL_DROP_W-1:0] diag_dropped_q,
    input logic         [NUM_INTERVALS_MAX-1:0] diag_rerun_q,
    input logic         [NUM_INTERVALS_MAX-1:0] diag_clean_q
);

  // Table word staged for every compared pattern
  logic [1:0]                 word_valid_q;
  logic [1:0][INTERVAL_W-1:0] word_interval_q;
  logic [1:0][ PATTERN_W-1:0] word_pattern_q;
  logic                       compare_slot;
  logic                       word_staged;

  assign compare_slot = misr_guard_sig.tag.pattern[0];
  assign word_staged = word_valid_q[compare_slot]
                    && (word_interval_q[compare_slot] == misr_guard_sig.tag.interval)
                    && (word_pattern_q[compare_slot] == misr_guard_sig.tag.pattern);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q    <= '0;
      word_interval_q <= '0;
      word_pattern_q  <= '0;
    end else begin
      if (diag_compare) begin
        word_valid_q[compare_slot] <= 1'b0;
      end
      if (store_diag_word.valid) begin
        word_valid_q[store_diag_word.pattern[0]]    <= 1'b1;
        word_interval_q[store_diag_word.pattern[0]] <= store_diag_word.interval;
        word_pattern_q[store_diag_word.pattern[0]]  <= store_diag_word.pattern;
      end
    end
  end

  a_word_staged :
  assert property (@(posedge clk) disable iff (!rst_n) diag_compare |-> word_staged);

  // FIFO requests
  a_push_only_on_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      diag_push |-> diag_result_valid_q1 && diag_result_fail_q1);

  a_drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      diag_drop |-> diag_push && diag_fifo_full && !diag_pop);

  a_pop_only_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) diag_pop |-> diag_access_status.head_valid);

  // Drop count
  a_dropped_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
      !access_unit_cmd.log_clear |=> diag_dropped_q >= $past(
      diag_dropped_q
  ));

  a_dropped_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      !access_unit_cmd.log_clear && diag_drop && (diag_dropped_q != '1) |=> diag_dropped_q == $past(
      diag_dropped_q
  ) + 1'b1);

  // Summary masks
  // A re-run that meets the exit order sets no summary bit
  a_no_summary_in_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      guard_diag_ctrl.exit_run && !access_unit_cmd.log_clear
      |=> diag_rerun_q == $past(
      diag_rerun_q
  ) && diag_clean_q == $past(
      diag_clean_q
  ));

  a_clean_after_rerun :
  assert property (@(posedge clk) disable iff (!rst_n) (diag_clean_q & ~diag_rerun_q) == '0);

  a_head_zero_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !diag_access_status.head_valid |-> diag_access_status.head == '0
      && diag_access_status.count == '0);

endmodule
