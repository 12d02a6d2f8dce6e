// Top-up stream check invariants
module uvl_guard_stream_check
  import uvl_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input decomp_prpg_t                    decomp_prpg_inject,
    input decomp_guard_t                   decomp_guard_stream,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            count_load_commit_q,
    input logic                            count_stream_shift_q,
    input logic                            count_stream_shift_det_q,
    input logic                            count_stream_end_q,
    input logic                            log_run_start,
    input logic                            log_in_run,
    input logic                            stream_inject_q1,
    input logic                            stream_word_done_q1,
    input logic                            stream_flush_q1,
    input logic                            stream_inject_q2,
    input logic                            stream_bist_inject,
    input logic                            stream_disarm,
    input logic                            stream_fold_q,
    input logic                            stream_armed_q,
    input logic                            stream_word_open_q,
    input logic                            stream_last_seen_q,
    input logic                            stream_last_q1,
    input logic                            stream_pending_q,
    input logic          [TOPUP_LEN_W-1:0] stream_words_q,
    input logic                            stream_parity_bad,
    input logic                            stream_outside,
    input logic                            stream_missing,
    input logic                            stream_length_bad,
    input logic                            stream_parity_error_q,
    input logic                            stream_parity_error_inv_q,
    input logic                            stream_length_error_q,
    input logic                            stream_length_error_inv_q
);

  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Registered injection
  a_inject_registered :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> stream_inject_q1 == $past(
      decomp_prpg_inject.valid
  ) && stream_flush_q1 == $past(
      decomp_guard_stream.flush
  ) && stream_inject_q2 == $past(
      stream_inject_q1
  ));

  a_word_done_with_slice :
  assert property (@(posedge clk) disable iff (!rst_n) stream_word_done_q1 |-> stream_inject_q1);

  // Fold
  // A disarmed fold is clear and compares nothing, a flush disarms it, and a
  // left word starts the next one from zero.
  a_disarmed_fold_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !stream_armed_q |-> !stream_fold_q);

  a_disarmed_no_compare :
  assert property (@(posedge clk) disable iff (!rst_n) !stream_armed_q |-> !stream_parity_bad);

  a_flush_disarms :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_flush_q1 |=> !stream_armed_q && !stream_fold_q);

  a_word_left_fold_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_bist_inject && stream_word_done_q1 && !stream_disarm |=> !stream_fold_q);

  a_commit_arms :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_load_commit_q && !stream_disarm |=> stream_armed_q && !stream_fold_q);

  // Word count
  // A commit starts the attempt with no word, and a word enters only with
  // the first slice after the previous one was left.
  a_commit_clears_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_load_commit_q || log_run_start |=> stream_words_q == '0 && !stream_word_open_q);

  a_word_enters_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_bist_inject && stream_word_open_q && !count_load_commit_q && !log_run_start
      |=> stream_words_q == $past(
      stream_words_q
  ));

  a_open_after_partial_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_bist_inject && !stream_word_done_q1 && !count_load_commit_q && !log_run_start
      |=> stream_word_open_q);

  // Slot checks
  // The end of window D-1 is a deterministic shift, and every shift strobe
  // consumes the injection flag unless the next injection meets it.
  a_end_is_det_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_stream_end_q |-> count_stream_shift_det_q);

  a_det_shift_is_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_stream_shift_det_q |-> count_stream_shift_q);

  a_shift_consumes_injection :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_stream_shift_q && !stream_bist_inject |=> !stream_pending_q);

  // Errors
  // Each is kept true and complemented, holds until rst_n and is set exactly
  // when one of its checks failed.
  a_error_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stream_parity_error_q != stream_parity_error_inv_q)
      && (stream_length_error_q != stream_length_error_inv_q));

  a_parity_error_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_parity_error_q |=> stream_parity_error_q);

  a_length_error_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_length_error_q |=> stream_length_error_q);

  a_parity_error_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stream_parity_error_q ##1 stream_parity_error_q |-> $past(
      stream_parity_bad
  ));

  a_length_error_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stream_length_error_q ##1 stream_length_error_q |-> $past(
      stream_outside || stream_missing || stream_length_bad
  ));

  // The last word seen is the flag of the last word left in this attempt
  logic last_seen_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seen_expected_q <= 1'b0;
    end else if (log_run_start || count_load_commit_q) begin
      last_seen_expected_q <= 1'b0;
    end else if (stream_bist_inject && stream_word_done_q1) begin
      last_seen_expected_q <= stream_last_q1;
    end
  end

  a_last_seen :
  assert property (@(posedge clk) disable iff (!rst_n) stream_last_seen_q == last_seen_expected_q);

  // The fold is armed only inside a run, and a run start begins unarmed
  a_fold_unarmed_outside_run :
  assert property (@(posedge clk) disable iff (!rst_n) !log_in_run |=> !stream_armed_q);

  a_fold_unarmed_at_run_start :
  assert property (@(posedge clk) disable iff (!rst_n) log_run_start |=> !stream_armed_q);

  // Each source of cause 23
  c_outside_injection :
  cover property (@(posedge clk) disable iff (!rst_n) stream_outside);
  c_missing_injection :
  cover property (@(posedge clk) disable iff (!rst_n) stream_missing);
  c_length_wrong :
  cover property (@(posedge clk) disable iff (!rst_n) stream_length_bad);

endmodule
