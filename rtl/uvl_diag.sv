// Diagnostic re-run checks and the fail FIFO
//
// During a diagnostic re-run we fold the 32 group parities of every masked
// unload shift into accumulators that restart at each pattern. When the MISR
// hands over the pattern's signature, its folded form and the group parities
// are compared with the pattern's table word, and a pattern that differs is
// pushed into the fail FIFO, or counted as dropped when the FIFO is full. The
// per-interval re-run, clean and no-table masks and the FIFO are part of the
// sticky log and are cleared only by LOG_CLEAR. A re-run whose last result
// meets the guard's exit order sets no mask bit.
module uvl_diag
  import uvl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_t          access_unit_cmd,
    input misr_guard_t   misr_guard_sig,
    input compact_diag_t compact_diag_parity,
    /* verilator lint_on UNUSEDSIGNAL */
    input access_diag_t  access_diag_pop,
    input guard_diag_t   guard_diag_ctrl,
    input store_diag_t   store_diag_word,

    output diag_access_t diag_access_status
);

  localparam int unsigned FOLD_W = MISR_W / 2;
  localparam int unsigned NUM_WORD_SLOTS = 2;

  // Group parity accumulators
  logic                                                diag_fold;
  logic        [  NUM_DIAG_GROUPS-1:0]                 diag_parity_base;
  logic        [  NUM_DIAG_GROUPS-1:0]                 diag_parity_q;

  // Table words, one slot per pattern parity
  logic        [   NUM_WORD_SLOTS-1:0][OTP_DATA_W-1:0] diag_word_q;
  logic                                                diag_word_slot;
  logic        [       OTP_DATA_W-1:0]                 diag_word;

  // Pattern compare
  logic                                                diag_compare;
  logic        [           FOLD_W-1:0]                 diag_folded;
  logic        [  NUM_DIAG_GROUPS-1:0]                 diag_groups;
  logic                                                diag_result_valid_q1;
  logic                                                diag_result_fail_q1;
  logic                                                diag_result_first_q1;
  logic                                                diag_result_last_q1;
  fail_entry_t                                         diag_result_entry_q1;

  // Re-run summary
  logic                                                diag_rerun_fail_q;
  logic                                                diag_rerun_fail_before;
  logic        [NUM_INTERVALS_MAX-1:0]                 diag_rerun_q;
  logic        [NUM_INTERVALS_MAX-1:0]                 diag_clean_q;
  logic        [NUM_INTERVALS_MAX-1:0]                 diag_no_table_q;

  // Fail FIFO
  logic                                                diag_push;
  logic                                                diag_fifo_push;
  logic                                                diag_pop;
  logic                                                diag_drop;
  logic                                                diag_fifo_head_valid;
  fail_entry_t                                         diag_fifo_head;
  logic        [     FAIL_COUNT_W-1:0]                 diag_fifo_count;
  logic                                                diag_fifo_full;
  logic        [      FAIL_DROP_W-1:0]                 diag_dropped_q;
  logic                                                diag_clear;

  assign diag_clear = access_unit_cmd.log_clear;

  // Group parity accumulators
  assign diag_fold = compact_diag_parity.valid & compact_diag_parity.tag.unload_valid
                   & compact_diag_parity.tag.diag;
  assign diag_parity_base = compact_diag_parity.tag.slot_first ? '0 : diag_parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_parity_q <= '0;
    end else if (diag_fold) begin
      diag_parity_q <= diag_parity_base ^ compact_diag_parity.parity;
    end
  end

  // Table words
  // uvl_store stages the word of the next pattern while this one is still
  // unloading, so two slots are kept and picked by the pattern's low bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_word_q <= '0;
    end else if (store_diag_word.valid) begin
      diag_word_q[store_diag_word.pattern[0]] <= store_diag_word.word;
    end
  end

  // Pattern compare
  assign diag_compare = misr_guard_sig.sig_valid & misr_guard_sig.tag.unload_valid
                      & misr_guard_sig.tag.diag;
  assign diag_word_slot = misr_guard_sig.tag.pattern[0];
  assign diag_word = diag_word_q[diag_word_slot];
  assign diag_folded = misr_guard_sig.signature[FOLD_W-1:0]
                     ^ misr_guard_sig.signature[MISR_W-1:FOLD_W];
  assign diag_groups = diag_parity_q ^ diag_word[OTP_DATA_W-1:FOLD_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_result_valid_q1 <= 1'b0;
    end else begin
      diag_result_valid_q1 <= diag_compare;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_result_fail_q1  <= 1'b0;
      diag_result_first_q1 <= 1'b0;
      diag_result_last_q1  <= 1'b0;
      diag_result_entry_q1 <= '0;
    end else if (diag_compare) begin
      diag_result_fail_q1 <= (diag_folded != diag_word[FOLD_W-1:0]) || (diag_groups != '0);
      diag_result_first_q1 <= misr_guard_sig.tag.pattern_first;
      diag_result_last_q1 <= misr_guard_sig.tag.pattern_last;
      diag_result_entry_q1.interval <= misr_guard_sig.tag.interval;
      diag_result_entry_q1.pattern <= misr_guard_sig.tag.pattern;
      diag_result_entry_q1.groups <= diag_groups;
    end
  end

  // Re-run summary
  // With a short shift the sequencer can finish the last unload after the
  // exit was ordered, so the last result only counts while no exit is in force.
  assign diag_rerun_fail_before = !diag_result_first_q1 && diag_rerun_fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_rerun_fail_q <= 1'b0;
    end else if (diag_result_valid_q1) begin
      diag_rerun_fail_q <= diag_rerun_fail_before || diag_result_fail_q1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_rerun_q    <= '0;
      diag_clean_q    <= '0;
      diag_no_table_q <= '0;
    end else if (diag_clear) begin
      diag_rerun_q    <= '0;
      diag_clean_q    <= '0;
      diag_no_table_q <= '0;
    end else begin
      if (diag_result_valid_q1 && diag_result_last_q1 && !guard_diag_ctrl.exit_run) begin
        diag_rerun_q[diag_result_entry_q1.interval] <= 1'b1;
        diag_clean_q[diag_result_entry_q1.interval] <=
            !(diag_rerun_fail_before || diag_result_fail_q1);
      end
      if (guard_diag_ctrl.no_table) begin
        diag_no_table_q[guard_diag_ctrl.interval] <= 1'b1;
      end
    end
  end

  // Fail FIFO
  // A pop meets the FIFO as it was before a push in the same cycle, so a pop
  // of an empty FIFO is refused and a full FIFO that is popped keeps the push.
  assign diag_push      = diag_result_valid_q1 && diag_result_fail_q1;
  assign diag_pop       = access_diag_pop.pop && diag_fifo_head_valid;
  assign diag_drop      = diag_push && diag_fifo_full && !diag_pop;
  assign diag_fifo_push = diag_push && !diag_drop;

  uvl_fifo #(
      .WIDTH($bits(fail_entry_t)),
      .DEPTH(FAIL_FIFO_DEPTH)
  ) u_fifo (
      .clk            (clk),
      .rst_n          (rst_n),
      .fifo_push      (diag_fifo_push),
      .fifo_push_data (diag_result_entry_q1),
      .fifo_pop       (diag_pop),
      .fifo_clear     (diag_clear),
      .fifo_head_valid(diag_fifo_head_valid),
      .fifo_head_data (diag_fifo_head),
      .fifo_count     (diag_fifo_count),
      .fifo_full      (diag_fifo_full)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_dropped_q <= '0;
    end else if (diag_clear) begin
      diag_dropped_q <= '0;
    end else if (diag_drop && (diag_dropped_q != '1)) begin
      diag_dropped_q <= diag_dropped_q + 1'b1;
    end
  end

  // Status to the register file
  assign diag_access_status.head_valid = diag_fifo_head_valid;
  assign diag_access_status.head       = diag_fifo_head_valid ? diag_fifo_head : '0;
  assign diag_access_status.count      = diag_fifo_count;
  assign diag_access_status.dropped    = diag_dropped_q;
  assign diag_access_status.rerun      = diag_rerun_q;
  assign diag_access_status.no_table   = diag_no_table_q;
  assign diag_access_status.clean      = diag_clean_q;

endmodule
