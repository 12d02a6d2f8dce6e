// Ring generator checks
module uvl_prpg_check
  import uvl_pkg::*;
// Checkers take whole bundles and read only some fields
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                          clk,
    input logic                          rst_n,
    input seq_prpg_t                     seq_prpg_ctrl,
    input decomp_prpg_t                  decomp_prpg_inject,
    input logic         [NUM_CHAINS-1:0] chain_si,
    input prpg_guard_t                   prpg_guard_parity,
    input logic         [    RING_W-1:0] prpg_ring_q
);
  /* verilator lint_on UNUSEDSIGNAL */

  // Table size
  if (uvl_table_pkg::TABLE_CHAINS != NUM_CHAINS) begin : g_table_rows
    $error(
        "phase-shifter table has %0d rows for %0d chains", uvl_table_pkg::TABLE_CHAINS, NUM_CHAINS
    );
  end

  logic prpg_check_any_strobe;

  assign prpg_check_any_strobe = seq_prpg_ctrl.clear | seq_prpg_ctrl.reseed | seq_prpg_ctrl.step;

  // Strobes
  a_strobes_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {seq_prpg_ctrl.clear, seq_prpg_ctrl.reseed, seq_prpg_ctrl.step, decomp_prpg_inject.valid}
  ));

  a_one_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {seq_prpg_ctrl.clear, seq_prpg_ctrl.reseed, seq_prpg_ctrl.step}
  ));

  // Parity duplicate
  a_parity_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      prpg_guard_parity.parity_predicted == prpg_guard_parity.parity_actual);

  // Ring and chain inputs
  a_ring_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !prpg_check_any_strobe |=> $stable(
      prpg_ring_q
  ));

  a_chain_si_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_prpg_ctrl.step |=> $stable(chain_si));

  for (genvar group = 0; group < NUM_CHAIN_GROUPS; group++) begin : g_hold
    a_group_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_prpg_ctrl.step && seq_prpg_ctrl.hold_groups[group]
        |=> $stable(
        chain_si[group*CHAIN_GROUP_W+:CHAIN_GROUP_W]
    ));
  end

endmodule
