// Decompressor: tester channel injection into the ring generator
module uvl_decomp
  import uvl_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic         [NUM_CHANNELS-1:0] tester_si,
    input  logic                            seq_decomp_sample,
    output decomp_prpg_t                    decomp_prpg_inject
);

  logic [NUM_CHANNELS-1:0] decomp_channel_q;
  logic                    decomp_valid_q;

  // Channel register, loaded once per warm-up and shift slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decomp_channel_q <= '0;
    end else if (seq_decomp_sample) begin
      decomp_channel_q <= tester_si;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decomp_valid_q <= 1'b0;
    end else begin
      decomp_valid_q <= seq_decomp_sample;
    end
  end

  // Channel c enters ring bits 8c and 8c+4
  always_comb begin
    decomp_prpg_inject       = '0;
    decomp_prpg_inject.valid = decomp_valid_q;
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      decomp_prpg_inject.inject[INJECT_STRIDE*channel]               = decomp_channel_q[channel];
      decomp_prpg_inject.inject[INJECT_STRIDE*channel+INJECT_OFFSET] = decomp_channel_q[channel];
    end
  end

endmodule
