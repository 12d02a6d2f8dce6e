// Decompressor checks
module uvl_decomp_check
  import uvl_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic         [NUM_CHANNELS-1:0] tester_si,
    input logic                            seq_decomp_sample,
    input decomp_prpg_t                    decomp_prpg_inject
);

  // Injection pattern of one channel word
  function automatic logic [RING_W-1:0] spread(input logic [NUM_CHANNELS-1:0] channels);
    spread = '0;
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      spread[INJECT_STRIDE*channel]               = channels[channel];
      spread[INJECT_STRIDE*channel+INJECT_OFFSET] = channels[channel];
    end
  endfunction

  a_valid_after_sample :
  assert property (@(posedge clk) disable iff (!rst_n) decomp_prpg_inject.valid == $past(
      seq_decomp_sample
  ));

  a_inject_is_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      decomp_prpg_inject.valid |-> decomp_prpg_inject.inject == spread(
      $past(tester_si)
  ));

  a_inject_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      seq_decomp_sample
  ) |-> $stable(
      decomp_prpg_inject.inject
  ));

endmodule
