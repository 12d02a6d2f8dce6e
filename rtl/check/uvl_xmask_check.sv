// X-mask checks
module uvl_xmask_check
  import uvl_pkg::*;
// Checkers take whole bundles and read only some fields
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                         clk,
    input logic                         rst_n,
    input seq_xmask_t                   seq_xmask_base,
    input seq_unload_t                  seq_unload_tag,
    input logic        [NUM_CHAINS-1:0] xmask_compact_mask,
    input logic        [NUM_CHAINS-1:0] xmask_shadow_q,
    input logic                         xmask_interval_switch
);
  /* verilator lint_on UNUSEDSIGNAL */

  a_strobes_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {seq_xmask_base.commit, seq_unload_tag.sample}
  ));

  a_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) seq_unload_tag.sample |-> !$isunknown(
      seq_unload_tag.tag
  ));

  // With overrides off the active mask moves only at an interval switch
  a_active_only_at_switch :
  assert property (@(posedge clk) disable iff (!rst_n) !xmask_interval_switch |=> $stable(
      xmask_compact_mask
  ));

  a_switch_takes_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      xmask_interval_switch |=> xmask_compact_mask == $past(
      xmask_shadow_q
  ));

  a_shadow_only_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_xmask_base.commit |=> $stable(
      xmask_shadow_q
  ));

endmodule
