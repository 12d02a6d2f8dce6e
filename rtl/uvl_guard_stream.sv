// Top-up stream checks: word parity fold and stream length
//
// We fold the channel bits of every injected slice into a running parity per
// stream word and compare it with the word's parity bit when the unpacker
// leaves the word (cause 22). We count the words that entered injection in
// each attempt and check them, with the last-word flag, at the end of the last
// shift of window D-1, and we check every injection and every deterministic
// shift against the slots of our own count (cause 23). Each check fires for
// one cycle, so both errors hold until rst_n, true and complemented.
module uvl_guard_stream
  import uvl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only channel bits 8c of the injection are folded
    /* verilator lint_off UNUSEDSIGNAL */
    input decomp_prpg_t  decomp_prpg_inject,
    /* verilator lint_on UNUSEDSIGNAL */
    input decomp_guard_t decomp_guard_stream,

    // Own counts and record copy
    input logic                   count_bist_q,
    input logic                   count_checking,
    input logic                   count_load_commit_q,
    input logic                   count_retry_start_q,
    input logic [  TOPUP_C_W-1:0] count_channels_q,
    input logic [TOPUP_LEN_W-1:0] count_stream_len_q,
    input logic                   count_stream_next_det_q,
    input logic                   count_stream_shift_q,
    input logic                   count_stream_shift_det_q,
    input logic                   count_stream_end_q,

    // Run state from the log
    input logic log_run_start,
    input logic log_in_run,
    input logic log_exit_run_q,

    output logic stream_parity_error_q,
    output logic stream_parity_error_inv_q,
    output logic stream_length_error_q,
    output logic stream_length_error_inv_q
);

  // Registered injection
  logic                    stream_inject_q1;
  logic [NUM_CHANNELS-1:0] stream_channel_q1;
  logic                    stream_word_done_q1;
  logic                    stream_parity_q1;
  logic                    stream_last_q1;
  logic                    stream_flush_q1;
  logic                    stream_inject_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_inject_q1    <= 1'b0;
      stream_channel_q1   <= '0;
      stream_word_done_q1 <= 1'b0;
      stream_parity_q1    <= 1'b0;
      stream_last_q1      <= 1'b0;
      stream_flush_q1     <= 1'b0;
      stream_inject_q2    <= 1'b0;
    end else begin
      stream_inject_q1    <= decomp_prpg_inject.valid;
      stream_word_done_q1 <= decomp_prpg_inject.valid & decomp_guard_stream.word_done;
      stream_parity_q1    <= decomp_guard_stream.parity;
      stream_last_q1      <= decomp_guard_stream.last;
      stream_flush_q1     <= decomp_guard_stream.flush;
      stream_inject_q2    <= stream_inject_q1;
      for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
        stream_channel_q1[channel] <= decomp_prpg_inject.inject[INJECT_STRIDE*channel];
      end
    end
  end

  // Slice parity over channels 0 to C-1
  logic [NUM_CHANNELS-1:0] stream_channel_mask;
  logic                    stream_slice;
  logic                    stream_bist_inject;

  always_comb begin
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      stream_channel_mask[channel] = channel < 32'(count_channels_q);
    end
  end

  assign stream_slice       = ^(stream_channel_q1 & stream_channel_mask);
  assign stream_bist_inject = stream_inject_q1 & count_bist_q;

  // Fold per word
  // The fold is armed at each record commit, where the stream starts again at
  // its base word, and disarmed by every flush and by the run events that
  // flush. A slice still in flight when the unpacker drops its word is then
  // never compared against a fold that was cleared under it.
  logic stream_fold_q;
  logic stream_armed_q;
  logic stream_disarm;
  logic stream_fold_next;
  logic stream_parity_bad;

  assign stream_disarm = log_run_start | !log_in_run | count_retry_start_q | log_exit_run_q
                       | stream_flush_q1;
  assign stream_fold_next = stream_fold_q ^ stream_slice;
  // Channels C to 7 must inject 0. Their bits are not in the word's parity,
  // and each enters the ring on two bits, so nothing else would see a stuck one.
  assign stream_parity_bad = (stream_armed_q & stream_bist_inject & stream_word_done_q1
                           & (stream_fold_next != stream_parity_q1))
                           | (stream_bist_inject & (|(stream_channel_q1 & ~stream_channel_mask)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_fold_q  <= 1'b0;
      stream_armed_q <= 1'b0;
    end else if (stream_disarm) begin
      stream_fold_q  <= 1'b0;
      stream_armed_q <= 1'b0;
    end else if (count_load_commit_q) begin
      stream_fold_q  <= 1'b0;
      stream_armed_q <= 1'b1;
    end else if (stream_bist_inject) begin
      stream_fold_q <= stream_word_done_q1 ? 1'b0 : stream_fold_next;
    end
  end

  // Words entered in this attempt
  // A word enters with its first injected slice and is left at word_done,
  // which can come with that same slice. A flush drops the open word.
  logic [TOPUP_LEN_W-1:0] stream_words_q;
  logic                   stream_word_open_q;
  logic                   stream_last_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_words_q     <= '0;
      stream_word_open_q <= 1'b0;
      stream_last_seen_q <= 1'b0;
    end else if (log_run_start || count_load_commit_q) begin
      stream_words_q     <= '0;
      stream_word_open_q <= 1'b0;
      stream_last_seen_q <= 1'b0;
    end else if (stream_bist_inject) begin
      if (!stream_word_open_q && stream_words_q != '1) begin
        stream_words_q <= stream_words_q + 1'b1;
      end
      stream_word_open_q <= !stream_word_done_q1;
      if (stream_word_done_q1) begin
        stream_last_seen_q <= stream_last_q1;
      end
    end else if (stream_flush_q1) begin
      stream_word_open_q <= 1'b0;
    end
  end

  // Injection since the last shift
  logic stream_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_pending_q <= 1'b0;
    end else if (stream_bist_inject) begin
      stream_pending_q <= 1'b1;
    end else if (log_run_start || count_load_commit_q || count_stream_shift_q) begin
      stream_pending_q <= 1'b0;
    end
  end

  // Length and slot checks
  // An injection prepares the next shift, so it is checked two cycles late
  // against our registered view of the slot that shifts next. The missing
  // injection and the length are checked one cycle after our count has taken
  // the shift, by which time the injection for that shift is registered.
  logic stream_outside;
  logic stream_missing;
  logic stream_length_bad;
  logic stream_length_any;

  assign stream_outside = stream_inject_q2 & count_bist_q & count_checking
                        & !count_stream_next_det_q;
  assign stream_missing = count_stream_shift_det_q & !stream_pending_q;
  assign stream_length_bad = count_stream_end_q
                           & ((stream_words_q != count_stream_len_q) | stream_word_open_q
                              | !stream_last_seen_q);
  assign stream_length_any = stream_outside | stream_missing | stream_length_bad;

  // Registered compares, sticky and kept true and complemented
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_parity_error_q     <= 1'b0;
      stream_parity_error_inv_q <= 1'b1;
      stream_length_error_q     <= 1'b0;
      stream_length_error_inv_q <= 1'b1;
    end else begin
      stream_parity_error_q     <= stream_parity_error_q | stream_parity_bad;
      stream_parity_error_inv_q <= stream_parity_error_inv_q & !stream_parity_bad;
      stream_length_error_q     <= stream_length_error_q | stream_length_any;
      stream_length_error_inv_q <= stream_length_error_inv_q & !stream_length_any;
    end
  end

endmodule
