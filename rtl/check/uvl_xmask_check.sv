// X-mask checks
module uvl_xmask_check
  import uvl_pkg::*;
// Checkers take whole bundles and read only some fields
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                                    clk,
    input logic                                    rst_n,
    input seq_xmask_t                              seq_xmask_base,
    input seq_unload_t                             seq_unload_tag,
    input store_xmask_t                            store_xmask_stage,
    input logic         [          NUM_CHAINS-1:0] xmask_compact_mask,
    input logic         [          NUM_CHAINS-1:0] xmask_shadow_q,
    input logic                                    mode_mfg,
    input logic                                    xmask_pattern_start,
    input logic         [INTERVAL_W+PATTERN_W-1:0] xmask_unload_key,
    input logic         [INTERVAL_W+PATTERN_W-1:0] xmask_push_key,
    input logic                                    xmask_stage_valid_q,
    input logic         [INTERVAL_W+PATTERN_W-1:0] xmask_stage_key_q,
    input logic                                    xmask_stage_hit,
    input logic                                    xmask_stage_consume
);
  /* verilator lint_on UNUSEDSIGNAL */

  a_strobes_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        seq_xmask_base.commit,
        seq_unload_tag.sample,
        store_xmask_stage.push,
        store_xmask_stage.clear
      }
  ));

  a_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) seq_unload_tag.sample |-> !$isunknown(
      seq_unload_tag.tag
  ));

  // The run pattern number is registered from the tag, so the tag must have
  // been in place for a cycle when it is sampled
  a_tag_stable_at_sample :
  assert property (@(posedge clk) disable iff (!rst_n) seq_unload_tag.sample |-> $stable(
      seq_unload_tag.tag
  ));

  // Active mask
  a_active_only_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) !xmask_pattern_start |=> $stable(
      xmask_compact_mask
  ));

  a_start_without_stage_takes_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      xmask_pattern_start && !mode_mfg && !xmask_stage_hit |=> xmask_compact_mask == $past(
      xmask_shadow_q
  ));

  a_shadow_only_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_xmask_base.commit |=> $stable(
      xmask_shadow_q
  ));

  // Override stage
  // A push with another pattern's key while the stage is in use would
  // overwrite entries before their pattern started.
  a_stage_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_xmask_stage.push && !store_xmask_stage.clear && xmask_stage_valid_q &&
      !xmask_stage_consume |-> xmask_push_key == xmask_stage_key_q);

  // A stage whose pattern has already started would never be applied
  a_stage_not_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      xmask_pattern_start && !mode_mfg && xmask_stage_valid_q |->
      xmask_stage_key_q >= xmask_unload_key);

  a_stage_applied_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      xmask_stage_consume && !store_xmask_stage.push |=> !xmask_stage_valid_q);

endmodule
