// Response register, X-mask and two-level XOR compactor
//
// Stage 0 registers chain_so and its window tag on the sequencer's sample.
// Stage 1 masks the 512 responses and folds them into 64 MISR inputs, each
// chain through its own weight-3 column. Stage 2 folds the 64 inputs into
// the 8 tester outputs, which stay 0 unless valid unload data is behind them.
module uvl_compact
  import uvl_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic          [  NUM_CHAINS-1:0] chain_so,
    input  seq_unload_t                      seq_unload_tag,
    input  logic          [  NUM_CHAINS-1:0] xmask_compact_mask,
    output compact_misr_t                    compact_misr_data,
    output logic          [NUM_CHANNELS-1:0] tester_so
);

  localparam int unsigned CP_TAPS = 3;

  // Stage 0
  logic     [NUM_CHAINS-1:0] compact_chain_so_s0_q;
  logic                      compact_valid_s0_q;
  win_tag_t                  compact_tag_s0_q;

  always_ff @(posedge clk) begin
    if (seq_unload_tag.sample) begin
      compact_chain_so_s0_q <= chain_so;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compact_valid_s0_q <= 1'b0;
    end else begin
      compact_valid_s0_q <= seq_unload_tag.sample;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compact_tag_s0_q <= '0;
    end else if (seq_unload_tag.sample) begin
      compact_tag_s0_q <= seq_unload_tag.tag;
    end
  end

  // Stage 1
  logic     [NUM_CHAINS-1:0] compact_masked_s1;
  logic     [    MISR_W-1:0] compact_space_s1;
  logic     [    MISR_W-1:0] compact_space_s1_q;
  logic                      compact_valid_s1_q;
  win_tag_t                  compact_tag_s1_q;

  assign compact_masked_s1 = compact_chain_so_s0_q & ~xmask_compact_mask;

  always_comb begin
    compact_space_s1 = '0;
    for (int unsigned chain = 0; chain < NUM_CHAINS; chain++) begin
      for (int unsigned tap = 0; tap < CP_TAPS; tap++) begin
        compact_space_s1[cp_tap(chain, tap)] ^= compact_masked_s1[chain];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (compact_valid_s0_q) begin
      compact_space_s1_q <= compact_space_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compact_valid_s1_q <= 1'b0;
    end else begin
      compact_valid_s1_q <= compact_valid_s0_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compact_tag_s1_q <= '0;
    end else if (compact_valid_s0_q) begin
      compact_tag_s1_q <= compact_tag_s0_q;
    end
  end

  assign compact_misr_data.valid = compact_valid_s1_q;
  assign compact_misr_data.data  = compact_space_s1_q;
  assign compact_misr_data.tag   = compact_tag_s1_q;

  // Stage 2
  logic [NUM_CHANNELS-1:0] compact_tester_s2;
  logic [NUM_CHANNELS-1:0] compact_tester_s2_q;
  logic                    compact_tester_valid_s2;

  always_comb begin
    compact_tester_s2 = '0;
    for (int unsigned misr_bit = 0; misr_bit < MISR_W; misr_bit++) begin
      compact_tester_s2[tester_tap(misr_bit)] ^= compact_space_s1_q[misr_bit];
    end
  end

  assign compact_tester_valid_s2 = compact_valid_s1_q & compact_tag_s1_q.unload_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compact_tester_s2_q <= '0;
    end else if (compact_tester_valid_s2) begin
      compact_tester_s2_q <= compact_tester_s2;
    end else begin
      compact_tester_s2_q <= '0;
    end
  end

  assign tester_so = compact_tester_s2_q;

endmodule
