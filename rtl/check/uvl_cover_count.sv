// Guard count cover points
module uvl_cover_count
  import uvl_pkg::*;
#(
    parameter int unsigned INTERVAL_COUNT_W = INTERVAL_W + 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 count_index_bad,
    input logic          [      INTERVAL_W-1:0] count_record_index_q,
    input logic          [INTERVAL_COUNT_W-1:0] count_commits_q,
    input logic                                 count_checking,
    input logic                                 count_bist_q,
    input logic                                 count_capture_start_q,
    input logic                                 count_shift_pulse_q,
    input logic                                 log_run_start,
    // Only the step and the hold groups are read
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_prpg_t                            seq_prpg_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 count_toggle_error_q,
    input logic                                 count_train_error_q,
    input logic                                 count_tp_retry_commit,
    input logic                                 count_tp_commit_edge,
    // Only the valid bit and the word strobes are read
    /* verilator lint_off UNUSEDSIGNAL */
    input decomp_prpg_t                         decomp_prpg_inject,
    input decomp_guard_t                        decomp_guard_stream,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 count_topup_q,
    input logic          [       TOPUP_C_W-1:0] count_channels_q,
    input logic                                 count_stream_next_det_q,
    input logic                                 count_stream_shift_det_q,
    input logic                                 count_stream_end_q,
    input logic                                 count_stream_parity_error_q,
    input logic                                 count_stream_length_error_q
);

  // Test-point commit edge placed at a retry's or re-run's first shift
  c_tp_retry_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_shift_pulse_q && count_tp_retry_commit && count_tp_commit_edge);

  // A stuck top index bit repeats records 0 to 7 from the ninth interval on
  c_index_repeat :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_index_bad && (count_commits_q == INTERVAL_COUNT_W'(8)) && (count_record_index_q == '0));

  // Low-toggle check: a held step compared, and a difference found
  c_toggle_held_step :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_checking && seq_prpg_ctrl.step && (seq_prpg_ctrl.hold_groups != '0));
  c_toggle_error :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(count_toggle_error_q));

  // Capture-train check: a train closed by the next shift in each mode, and a
  // difference found
  logic train_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_open_q <= 1'b0;
    end else if (log_run_start || count_shift_pulse_q) begin
      train_open_q <= 1'b0;
    end else if (count_capture_start_q) begin
      train_open_q <= 1'b1;
    end
  end

  c_train_checked_bist :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_checking && train_open_q && count_shift_pulse_q && count_bist_q);
  c_train_checked_mfg :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_checking && train_open_q && count_shift_pulse_q && !count_bist_q);
  c_train_error :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(count_train_error_q));


  // Top-up fold compared at the end of a word, for each channel count
  logic stream_word_compare;

  assign stream_word_compare = count_checking && count_bist_q && decomp_prpg_inject.valid
                            && decomp_guard_stream.word_done;

  c_stream_fold_c1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      stream_word_compare && count_channels_q == TOPUP_C_W'(1));
  c_stream_fold_c2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      stream_word_compare && count_channels_q == TOPUP_C_W'(2));
  c_stream_fold_c4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      stream_word_compare && count_channels_q == TOPUP_C_W'(4));
  c_stream_fold_c8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      stream_word_compare && count_channels_q == TOPUP_C_W'(8));
  c_stream_last_word :
  cover property (@(posedge clk) disable iff (!rst_n)
      stream_word_compare && decomp_guard_stream.last);
  c_stream_flush :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_checking && count_topup_q && decomp_guard_stream.flush);

  // Slot and length checks: an injection into the last deterministic slot
  // of a window whose next one is pseudo-random, a deterministic shift, the
  // end of window D-1, and each error
  c_stream_tail_follows :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_checking && count_topup_q && count_shift_pulse_q && !count_stream_next_det_q);
  c_stream_det_shift :
  cover property (@(posedge clk) disable iff (!rst_n) count_stream_shift_det_q);
  c_stream_end_check :
  cover property (@(posedge clk) disable iff (!rst_n) count_stream_end_q);
  c_stream_parity_error :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(count_stream_parity_error_q));
  c_stream_length_error :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(count_stream_length_error_q));

endmodule
