// SECDED (72,64) decoder, two register stages
//
// The first stage registers the word with its syndrome and overall parity, and
// the second corrects a single data bit and classifies the word. A tag rides
// along so that the client knows which read each word answers. A flush empties
// both stages for the client, while every answered word still reaches the
// seen output so that its single-bit error is counted.
module uvl_store_secded
  import uvl_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   flush,
    input  logic                   in_valid,
    input  logic                   in_seen,
    input  logic [ OTP_DATA_W-1:0] in_data,
    input  logic [OTP_CHECK_W-1:0] in_check,
    input  logic                   in_error,
    input  logic [      TAG_W-1:0] in_tag,
    output logic                   out_valid,
    output logic                   out_seen,
    output logic [ OTP_DATA_W-1:0] out_data,
    output logic [      TAG_W-1:0] out_tag,
    output logic                   out_corrected,
    output logic                   out_uncorrectable
);

  localparam int unsigned SyndromeW = OTP_CHECK_W - 1;
  localparam int unsigned CodeLast = OTP_DATA_W + SyndromeW;

  // Code position of every data bit (positions that are not powers of two)
  typedef logic [OTP_DATA_W-1:0][SyndromeW-1:0] position_table_t;

  function automatic position_table_t position_table();
    position_table_t table_out;
    int unsigned     count;
    table_out = '0;
    count     = 0;
    for (int unsigned candidate = 1; candidate <= CodeLast; candidate++) begin
      if ((candidate & (candidate - 1)) != 0) begin
        table_out[count] = SyndromeW'(candidate);
        count++;
      end
    end
    return table_out;
  endfunction

  // Data bits covered by each check bit
  typedef logic [SyndromeW-1:0][OTP_DATA_W-1:0] check_table_t;

  function automatic check_table_t check_table(input position_table_t positions);
    check_table_t table_out;
    for (int unsigned m = 0; m < SyndromeW; m++) begin
      for (int unsigned i = 0; i < OTP_DATA_W; i++) begin
        table_out[m][i] = positions[i][m];
      end
    end
    return table_out;
  endfunction

  localparam position_table_t DataPosition = position_table();
  localparam check_table_t CheckCover = check_table(DataPosition);

  // Stage 1: syndrome and overall parity
  logic [SyndromeW-1:0] in_syndrome;
  logic                 in_parity;

  for (genvar m = 0; m < SyndromeW; m++) begin : g_syndrome
    assign in_syndrome[m] = in_check[m] ^ (^(in_data & CheckCover[m]));
  end

  assign in_parity = ^{in_data, in_check};

  logic                  s1_valid_q;
  logic                  s1_seen_q;
  logic [OTP_DATA_W-1:0] s1_data_q;
  logic [ SyndromeW-1:0] s1_syndrome_q;
  logic                  s1_parity_q;
  logic                  s1_error_q;
  logic [     TAG_W-1:0] s1_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_seen_q  <= 1'b0;
    end else begin
      s1_valid_q <= in_valid && !flush;
      s1_seen_q  <= in_seen;
    end
  end

  always_ff @(posedge clk) begin
    if (in_seen) begin
      s1_data_q     <= in_data;
      s1_syndrome_q <= in_syndrome;
      s1_parity_q   <= in_parity;
      s1_error_q    <= in_error;
      s1_tag_q      <= in_tag;
    end
  end

  // Stage 2: correct and classify
  logic                  s1_single;
  logic                  s1_beyond;
  logic                  s1_double;
  logic [OTP_DATA_W-1:0] s1_flip;

  assign s1_beyond = s1_syndrome_q > SyndromeW'(CodeLast);
  assign s1_single = s1_parity_q && !s1_beyond;
  assign s1_double = !s1_parity_q && (s1_syndrome_q != '0);

  always_comb begin
    for (int unsigned i = 0; i < OTP_DATA_W; i++) begin
      s1_flip[i] = s1_single && (s1_syndrome_q == DataPosition[i]);
    end
  end

  logic                  s2_valid_q;
  logic                  s2_seen_q;
  logic [OTP_DATA_W-1:0] s2_data_q;
  logic                  s2_corrected_q;
  logic                  s2_uncorrectable_q;
  logic [     TAG_W-1:0] s2_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_seen_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !flush;
      s2_seen_q  <= s1_seen_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_seen_q) begin
      s2_data_q          <= s1_data_q ^ s1_flip;
      s2_corrected_q     <= s1_single && !s1_error_q;
      s2_uncorrectable_q <= s1_error_q || s1_double || (s1_parity_q && s1_beyond);
      s2_tag_q           <= s1_tag_q;
    end
  end

  assign out_valid         = s2_valid_q;
  assign out_seen          = s2_seen_q;
  assign out_data          = s2_data_q;
  assign out_tag           = s2_tag_q;
  assign out_corrected     = s2_corrected_q;
  assign out_uncorrectable = s2_uncorrectable_q;

endmodule
