// Top-up word check of uvl_store
//
// Record word 12 is checked over two cycles. The first registers the field
// checks and the product D*L, and the second shifts the product by C, forms
// the stream's last bit index and compares the word count that the bits need
// with STREAM_LEN. The record becomes valid, or bad, with the second cycle.
module uvl_store_topup
  import uvl_pkg::*;
#(
    parameter int unsigned BIT_INDEX_W = $clog2(OTP_DATA_W)
) (
    input logic clk,
    input logic rst_n,

    // Word 12 as it leaves the decoder
    input logic                   check_load,
    input logic                   check_stage,
    input logic [ OTP_DATA_W-1:0] check_word,
    input logic [            2:0] check_low_toggle,
    input logic [  PATTERN_W-1:0] check_pattern_last,
    input logic [SHIFT_LEN_W-1:0] check_shift_len,

    // Result, one cycle after check_load. The caller drops a result that
    // meets a command or another error.
    output logic                   check_done,
    output logic                   check_bad,
    output logic                   check_done_stage,
    output logic [BIT_INDEX_W-1:0] check_last_bit
);

  localparam int unsigned ProductW = TOPUP_D_W + SHIFT_LEN_W;
  localparam int unsigned BitsW = ProductW + 3;
  localparam int unsigned AddrEndW = OTP_ADDR_W + 1;
  localparam logic [AddrEndW-1:0] AddrEnd = AddrEndW'(1) << OTP_ADDR_W;

  // Word 12 fields
  localparam int unsigned DLsb = 0;
  localparam int unsigned CLsb = 16;
  localparam int unsigned AddrLsb = 32;
  localparam int unsigned LenLsb = 48;

  logic [  TOPUP_D_W-1:0] word_det_patterns;
  logic [  TOPUP_C_W-1:0] word_channels;
  logic [ OTP_ADDR_W-1:0] word_addr;
  logic [TOPUP_LEN_W-1:0] word_len;
  logic                   word_reserved_set;

  assign word_det_patterns = check_word[DLsb+:TOPUP_D_W];
  assign word_channels = check_word[CLsb+:TOPUP_C_W];
  assign word_addr = check_word[AddrLsb+:OTP_ADDR_W];
  assign word_len = check_word[LenLsb+:TOPUP_LEN_W];
  assign word_reserved_set = (check_word[CLsb-1:DLsb+TOPUP_D_W] != '0) ||
      (check_word[AddrLsb-1:CLsb+TOPUP_C_W] != '0);

  // Field checks
  logic       word_topup;
  logic       word_channels_legal;
  logic       word_count_legal;
  logic       word_range_legal;
  logic       word_fields_bad;
  logic [1:0] word_channel_shift;

  assign word_topup = word_det_patterns != '0;
  assign word_channels_legal = word_channels inside {4'd1, 4'd2, 4'd4, 4'd8};
  assign word_count_legal = word_det_patterns <= {1'b0, check_pattern_last} + 1'b1;
  assign word_range_legal = (word_len != '0) && ({1'b0, word_addr} + {1'b0, word_len} <= AddrEnd);

  always_comb begin
    if (word_topup) begin
      word_fields_bad = word_reserved_set || !word_channels_legal || !word_count_legal ||
          !word_range_legal || (check_low_toggle != '0);
    end else begin
      word_fields_bad = check_word != '0;
    end
  end

  always_comb begin
    case (word_channels)
      4'd2:    word_channel_shift = 2'd1;
      4'd4:    word_channel_shift = 2'd2;
      4'd8:    word_channel_shift = 2'd3;
      default: word_channel_shift = 2'd0;
    endcase
  end

  // First cycle
  logic                   first_valid_q;
  logic                   first_stage_q;
  logic                   first_topup_q;
  logic                   first_fields_bad_q;
  logic [   ProductW-1:0] first_product_q;
  logic [            1:0] first_shift_q;
  logic [TOPUP_LEN_W-1:0] first_len_minus_one_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= 1'b0;
    end else begin
      first_valid_q <= check_load;
    end
  end

  always_ff @(posedge clk) begin
    if (check_load) begin
      first_stage_q         <= check_stage;
      first_topup_q         <= word_topup;
      first_fields_bad_q    <= word_fields_bad;
      first_product_q       <= ProductW'(word_det_patterns) * ProductW'(check_shift_len);
      first_shift_q         <= word_channel_shift;
      first_len_minus_one_q <= word_len - 1'b1;
    end
  end

  // Second cycle: the length rule 64*(LEN-1) < D*L*C <= 64*LEN is LEN-1 equal
  // to (D*L*C - 1) div 64, and the remainder is the index of the last bit
  logic [BitsW-1:0] stream_bits;
  logic [BitsW-1:0] stream_last_index;
  logic             length_bad;

  assign stream_bits = BitsW'(first_product_q) << first_shift_q;
  assign stream_last_index = stream_bits - 1'b1;
  assign length_bad        = first_topup_q &&
      (TOPUP_LEN_W'(stream_last_index[BitsW-1:BIT_INDEX_W]) != first_len_minus_one_q);

  assign check_done = first_valid_q;
  assign check_bad = check_done && (first_fields_bad_q || length_bad);
  assign check_done_stage = first_stage_q;
  assign check_last_bit = stream_last_index[BIT_INDEX_W-1:0];

endmodule
