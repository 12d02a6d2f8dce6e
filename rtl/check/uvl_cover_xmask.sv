// X-mask cover points
module uvl_cover_xmask
  import uvl_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    // Only a few fields of each bundle are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_len_t                             access_xmask_len,
    input seq_unload_t                          seq_unload_tag,
    input seq_xmask_t                           seq_xmask_base,
    input logic          [      NUM_CHAINS-1:0] store_xmask_base,
    input access_xmask_t                        access_xmask_mfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 mode_mfg,
    input logic                                 xmask_pattern_start,
    input logic                                 xmask_stage_consume,
    input logic          [NUM_CHAIN_GROUPS-1:0] xmask_stage_groups_q,
    input logic          [      NUM_CHAINS-1:0] xmask_shadow_q,
    input logic          [      NUM_CHAINS-1:0] xmask_mfg_mask
);

  // Overrides at the ends of an interval
  c_override_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      xmask_stage_consume && seq_unload_tag.tag.pattern_first);
  c_override_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      xmask_stage_consume && seq_unload_tag.tag.pattern_last);
  c_override_eight_groups :
  cover property (@(posedge clk) disable iff (!rst_n)
      xmask_stage_consume && (xmask_stage_groups_q == '1));

  // The last pattern of an interval other than the last one unloads in the
  // next interval's first window
  c_override_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      xmask_stage_consume && seq_unload_tag.tag.pattern_last
      && (seq_unload_tag.tag.interval != access_xmask_len.interval_last));

  // Interval mask changes at an interval boundary
  c_mask_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_xmask_base.commit && (store_xmask_base != xmask_shadow_q) && (xmask_shadow_q != '0));

  // Manufacturing overrides from the registers
  c_mfg_override :
  cover property (@(posedge clk) disable iff (!rst_n)
      xmask_pattern_start && mode_mfg && (xmask_mfg_mask != access_xmask_mfg.mask));

endmodule
