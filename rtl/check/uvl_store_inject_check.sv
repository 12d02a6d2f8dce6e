// Stream word to injection checks, bound to the decompressor
//
// The checker copies every word that the unpacker pops from the stream
// buffer and follows its bits as the sequencer steps, so each injected slice
// must be the next C bits of that word, and a word is left only after its
// last slice or at the last slot. With the stream buffer's own checks this
// follows every stream word from its read to its injection.
module uvl_store_inject_check
  import uvl_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input seq_decomp_t   seq_decomp_ctrl,
    // Only the word and its last flag are followed here
    /* verilator lint_off UNUSEDSIGNAL */
    input store_stream_t store_decomp_stream,
    /* verilator lint_on UNUSEDSIGNAL */
    input decomp_store_t decomp_store_pop,
    input decomp_prpg_t  decomp_prpg_inject,
    input logic          word_valid_q
);

  localparam int unsigned BitIndexW = $clog2(OTP_DATA_W);
  localparam int unsigned OffsetW = BitIndexW + 1;

  logic               flush;
  logic [OffsetW-1:0] slice_width;

  assign flush = seq_decomp_ctrl.flush;

  always_comb begin
    case (seq_decomp_ctrl.channels)
      TOPUP_C_W'(2): slice_width = OffsetW'(2);
      TOPUP_C_W'(4): slice_width = OffsetW'(4);
      TOPUP_C_W'(8): slice_width = OffsetW'(8);
      default:       slice_width = OffsetW'(1);
    endcase
  end

  // Copy of the word held and the bits taken from it
  logic                  copy_hold_q;
  logic [OTP_DATA_W-1:0] copy_word_q;
  logic [   OffsetW-1:0] copy_offset_q;
  logic                  copy_last_q;
  logic                  copy_step;
  logic                  copy_spent;

  assign copy_step  = seq_decomp_ctrl.stream_step && copy_hold_q && !flush;
  assign copy_spent = (copy_offset_q + slice_width) >= OffsetW'(OTP_DATA_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_hold_q <= 1'b0;
    end else if (flush) begin
      copy_hold_q <= 1'b0;
    end else if (decomp_store_pop.pop) begin
      copy_hold_q <= 1'b1;
    end else if (copy_step && (seq_decomp_ctrl.stream_last || (copy_spent && !copy_last_q))) begin
      copy_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (decomp_store_pop.pop) begin
      copy_word_q   <= store_decomp_stream.data;
      copy_offset_q <= '0;
      copy_last_q   <= store_decomp_stream.last;
    end else if (copy_step) begin
      copy_offset_q <= copy_offset_q + slice_width;
    end
  end

  // Channels that the step's slice must put on the ring
  logic                    expect_valid_q;
  logic [NUM_CHANNELS-1:0] expect_channels_q;
  logic [NUM_CHANNELS-1:0] inject_channels;
  logic [NUM_CHANNELS-1:0] channels_at_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= 1'b0;
    end else begin
      expect_valid_q <= copy_step;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      expect_channels_q[c] <= (OffsetW'(c) < slice_width) &&
          copy_word_q[BitIndexW'(copy_offset_q+OffsetW'(c))];
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      inject_channels[c]    = decomp_prpg_inject.inject[INJECT_STRIDE*c];
      channels_at_offset[c] = decomp_prpg_inject.inject[INJECT_STRIDE*c+INJECT_OFFSET];
    end
  end

  // A word only after the one before has been left
  a_pop_after_leave :
  assert property (@(posedge clk) disable iff (!rst_n) decomp_store_pop.pop |-> !copy_hold_q);

  a_hold_matches_copy :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid_q == copy_hold_q);

  // Every step injects the next slice of the word, once
  a_step_injects :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid_q && !flush |-> decomp_prpg_inject.valid);

  a_slice_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid_q && !flush |-> inject_channels == expect_channels_q);

  a_inject_both_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      decomp_prpg_inject.valid |-> (inject_channels == channels_at_offset));

  a_inject_after_step :
  assert property (@(posedge clk) disable iff (!rst_n) decomp_prpg_inject.valid && !$past(
      seq_decomp_ctrl.sample
  ) |-> expect_valid_q);

endmodule
