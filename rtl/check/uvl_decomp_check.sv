// Decompressor checks
module uvl_decomp_check
  import uvl_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic          [NUM_CHANNELS-1:0] tester_si,
    input seq_decomp_t                      seq_decomp_ctrl,
    // Only the flags of these bundles are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input store_stream_t                    store_decomp_stream,
    input decomp_guard_t                    decomp_guard_stream,
    /* verilator lint_on UNUSEDSIGNAL */
    input decomp_store_t                    decomp_store_pop,
    input decomp_seq_t                      decomp_seq_ready,
    input decomp_prpg_t                     decomp_prpg_inject,
    input logic                             word_valid_q,
    input logic                             word_last_q,
    input logic                             word_bits,
    input logic                             word_leave
);

  // Injection pattern of one channel word
  function automatic logic [RING_W-1:0] spread(input logic [NUM_CHANNELS-1:0] channels);
    spread = '0;
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      spread[INJECT_STRIDE*channel]               = channels[channel];
      spread[INJECT_STRIDE*channel+INJECT_OFFSET] = channels[channel];
    end
  endfunction

  function automatic logic [NUM_CHANNELS-1:0] channel_mask(input logic [TOPUP_C_W-1:0] channels);
    case (channels)
      TOPUP_C_W'(1): channel_mask = NUM_CHANNELS'(8'h01);
      TOPUP_C_W'(2): channel_mask = NUM_CHANNELS'(8'h03);
      TOPUP_C_W'(4): channel_mask = NUM_CHANNELS'(8'h0F);
      TOPUP_C_W'(8): channel_mask = NUM_CHANNELS'(8'hFF);
      default:       channel_mask = '0;
    endcase
  endfunction

  logic [NUM_CHANNELS-1:0] inject_channels;

  always_comb begin
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      inject_channels[channel] = decomp_prpg_inject.inject[INJECT_STRIDE*channel];
    end
  end

  // Manufacturing sample
  a_valid_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) decomp_prpg_inject.valid == ($past(
      seq_decomp_ctrl.sample || (seq_decomp_ctrl.stream_step && word_valid_q && !seq_decomp_ctrl.flush)
  ) && !seq_decomp_ctrl.flush));

  a_inject_is_sample :
  assert property (@(posedge clk) disable iff (!rst_n) decomp_prpg_inject.valid && $past(
      seq_decomp_ctrl.sample
  ) |-> decomp_prpg_inject.inject == spread(
      $past(tester_si)
  ));

  a_inject_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      seq_decomp_ctrl.sample || seq_decomp_ctrl.stream_step
  ) |-> $stable(
      decomp_prpg_inject.inject
  ));

  a_sample_not_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seq_decomp_ctrl.sample && (seq_decomp_ctrl.stream_step || seq_decomp_ctrl.flush)));

  // Stream steps
  a_step_with_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_decomp_ctrl.stream_step && !seq_decomp_ctrl.flush |-> word_valid_q && word_bits);

  a_step_channels_only :
  assert property (@(posedge clk) disable iff (!rst_n) decomp_prpg_inject.valid && $past(
      seq_decomp_ctrl.stream_step
  ) |-> (inject_channels & ~channel_mask(
      $past(seq_decomp_ctrl.channels)
  )) == '0);

  a_last_with_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_decomp_ctrl.stream_last |-> seq_decomp_ctrl.stream_step);

  a_word_done_with_inject :
  assert property (@(posedge clk) disable iff (!rst_n)
      decomp_guard_stream.word_done |-> decomp_prpg_inject.valid);

  // A last word is never crossed without the last slot
  a_pop_only_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      decomp_store_pop.pop |-> !word_valid_q && store_decomp_stream.valid && !seq_decomp_ctrl.flush);

  a_last_word_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid_q && word_last_q && !seq_decomp_ctrl.flush && !(
      seq_decomp_ctrl.stream_step && seq_decomp_ctrl.stream_last) |=> word_valid_q);

  a_leave_last_word_at_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_leave && word_last_q |-> seq_decomp_ctrl.stream_last);

  a_ready_has_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      decomp_seq_ready.ready |-> word_valid_q && word_bits);

  // Flush empties the unpacker
  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_decomp_ctrl.flush |=> !word_valid_q && !decomp_seq_ready.ready && !decomp_prpg_inject.valid);

  a_flush_no_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_decomp_ctrl.flush |-> !decomp_store_pop.pop && !decomp_guard_stream.word_done
      && decomp_guard_stream.flush);

endmodule
