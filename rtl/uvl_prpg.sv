// Ring generator, phase shifter and chain input register
//
// The 64-bit ring multiplies by x modulo the PRPG polynomial at every step,
// with the decompressor injection XORed into the next state. At the same step
// the phase shifter output is registered on chain_si, except for the 64-chain
// groups held by the sequencer. A BIST step shifts out the current ring state
// and a decompressor step the injected next state. A parity duplicate of the
// ring is carried from the ring's own next-state equations and compared with
// the real parity in the guard every cycle.
module uvl_prpg
  import uvl_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  seq_prpg_t                     seq_prpg_ctrl,
    input  logic         [    RING_W-1:0] store_prpg_seed,
    input  decomp_prpg_t                  decomp_prpg_inject,
    output logic         [NUM_CHAINS-1:0] chain_si,
    output prpg_guard_t                   prpg_guard_parity
);

  localparam int unsigned PS_TAPS = 3;
  localparam logic PRPG_POLY_PARITY = ^PRPG_POLY;

  logic [    RING_W-1:0] prpg_ring_q;
  logic [    RING_W-1:0] prpg_ring_stepped;
  logic [    RING_W-1:0] prpg_ring_inject;
  logic [    RING_W-1:0] prpg_ring_d;
  logic                  prpg_ring_load;
  logic                  prpg_parity_q;
  logic                  prpg_parity_stepped;
  logic                  prpg_parity_d;
  logic [    RING_W-1:0] prpg_ring_phase;
  logic [NUM_CHAINS-1:0] prpg_chain_phase;
  logic [NUM_CHAINS-1:0] prpg_chain_si_q;
  logic [NUM_CHAINS-1:0] prpg_chain_load;

  // Ring next state
  assign prpg_ring_inject  = decomp_prpg_inject.valid ? decomp_prpg_inject.inject : '0;
  assign prpg_ring_stepped = galois_step(prpg_ring_q, PRPG_POLY) ^ prpg_ring_inject;

  // The sequencer never raises two strobes together, the order here only
  // keeps the mux free of a don't-care.
  always_comb begin
    prpg_ring_d = prpg_ring_stepped;
    if (seq_prpg_ctrl.clear) begin
      prpg_ring_d = '0;
    end else if (seq_prpg_ctrl.reseed) begin
      prpg_ring_d = store_prpg_seed;
    end
  end

  assign prpg_ring_load = seq_prpg_ctrl.clear | seq_prpg_ctrl.reseed | seq_prpg_ctrl.step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prpg_ring_q <= '0;
    end else if (prpg_ring_load) begin
      prpg_ring_q <= prpg_ring_d;
    end
  end

  // Parity prediction
  // The shift drops bit 63 and the feedback adds the polynomial's parity when
  // bit 63 was set, so the step changes the parity by bit 63 times (1 XOR
  // polynomial parity). The base is the predicted parity itself, so a flipped
  // ring bit keeps mismatching until the next clear or reseed.
  assign prpg_parity_stepped = prpg_parity_q
                             ^ (prpg_ring_q[RING_W-1] & ~PRPG_POLY_PARITY)
                             ^ (decomp_prpg_inject.valid & (^decomp_prpg_inject.inject));

  always_comb begin
    prpg_parity_d = prpg_parity_stepped;
    if (seq_prpg_ctrl.clear) begin
      prpg_parity_d = 1'b0;
    end else if (seq_prpg_ctrl.reseed) begin
      prpg_parity_d = ^store_prpg_seed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prpg_parity_q <= 1'b0;
    end else if (prpg_ring_load) begin
      prpg_parity_q <= prpg_parity_d;
    end
  end

  assign prpg_guard_parity.parity_predicted = prpg_parity_q;
  assign prpg_guard_parity.parity_actual = ^prpg_ring_q;

  // Phase shifter
  // In manufacturing mode the tester's bits for a shift arrive only one slot
  // ahead, so the ring cannot run a step ahead of the chains as it does in
  // BIST mode. A decompressor step therefore loads the chains from the ring
  // state that it produces.
  assign prpg_ring_phase = decomp_prpg_inject.valid ? prpg_ring_stepped : prpg_ring_q;

  always_comb begin
    for (int unsigned chain = 0; chain < NUM_CHAINS; chain++) begin
      prpg_chain_phase[chain] = 1'b0;
      for (int unsigned tap = 0; tap < PS_TAPS; tap++) begin
        prpg_chain_phase[chain] ^= prpg_ring_phase[ps_tap(chain, tap)];
      end
    end
  end

  // Chain inputs with group hold
  for (genvar group = 0; group < NUM_CHAIN_GROUPS; group++) begin : g_group_load
    assign prpg_chain_load[group*CHAIN_GROUP_W+:CHAIN_GROUP_W] =
        {CHAIN_GROUP_W{seq_prpg_ctrl.step & ~seq_prpg_ctrl.hold_groups[group]}};
  end

  // No reset: every run loads all 512 chain inputs at the step that follows
  // its first reseed or decompressor start, before its first shift edge, so
  // no run can see a reset value.
  always_ff @(posedge clk) begin
    for (int unsigned chain = 0; chain < NUM_CHAINS; chain++) begin
      if (prpg_chain_load[chain]) begin
        prpg_chain_si_q[chain] <= prpg_chain_phase[chain];
      end
    end
  end

  assign chain_si = prpg_chain_si_q;

endmodule
