// Per-chain X-mask with shadow, override stage and active register
//
// In BIST mode the sequencer's strobe commits the store's mask base of an
// interval into the shadow, and uvl_store fills the override stage with the entries of one pattern
// ahead of its unload. At every pattern start (the sample that carries the
// first shift of a valid unload) the active mask reloads from the shadow, with
// the stage's group words in place when the stage belongs to that pattern, and
// the stage empties. In manufacturing mode the reload takes the register base
// and the register overrides that name the run pattern instead.
module uvl_xmask
  import uvl_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Only the mode and the pattern count are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_len_t                       access_xmask_len,
    /* verilator lint_on UNUSEDSIGNAL */
    input  access_xmask_t                  access_xmask_mfg,
    input  seq_xmask_t                     seq_xmask_base,
    input  logic          [NUM_CHAINS-1:0] store_xmask_base,
    input  seq_unload_t                    seq_unload_tag,
    input  store_xmask_t                   store_xmask_stage,
    output logic          [NUM_CHAINS-1:0] xmask_compact_mask
);

  localparam int unsigned KeyW = INTERVAL_W + PATTERN_W;

  logic mode_mfg;

  assign mode_mfg = access_xmask_len.mode == MODE_MFG;

  // Pattern start
  logic            xmask_pattern_start;
  logic [KeyW-1:0] xmask_unload_key;

  assign xmask_pattern_start = seq_unload_tag.sample && seq_unload_tag.tag.unload_valid &&
      seq_unload_tag.tag.slot_first;
  assign xmask_unload_key = {seq_unload_tag.tag.interval, seq_unload_tag.tag.pattern};

  // Shadow of the interval base
  logic [NUM_CHAINS-1:0] xmask_shadow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xmask_shadow_q <= '0;
    end else if (seq_xmask_base.commit) begin
      xmask_shadow_q <= store_xmask_base;
    end
  end

  // Override stage, one word per group for one pattern
  logic                                           xmask_stage_valid_q;
  logic [            KeyW-1:0]                    xmask_stage_key_q;
  logic [NUM_CHAIN_GROUPS-1:0]                    xmask_stage_groups_q;
  logic [NUM_CHAIN_GROUPS-1:0][CHAIN_GROUP_W-1:0] xmask_stage_words_q;
  logic [            KeyW-1:0]                    xmask_push_key;
  logic [NUM_CHAIN_GROUPS-1:0]                    xmask_push_group;
  logic                                           xmask_push_fresh;
  logic                                           xmask_stage_hit;
  logic                                           xmask_stage_consume;

  assign xmask_push_key      = {store_xmask_stage.entry.interval, store_xmask_stage.entry.pattern};
  assign xmask_push_group    = NUM_CHAIN_GROUPS'(1) << store_xmask_stage.entry.group;
  assign xmask_push_fresh    = !xmask_stage_valid_q || (xmask_stage_key_q != xmask_push_key);
  assign xmask_stage_hit     = xmask_stage_valid_q && (xmask_stage_key_q == xmask_unload_key);
  assign xmask_stage_consume = xmask_pattern_start && !mode_mfg && xmask_stage_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xmask_stage_valid_q  <= 1'b0;
      xmask_stage_key_q    <= '0;
      xmask_stage_groups_q <= '0;
    end else if (store_xmask_stage.clear) begin
      xmask_stage_valid_q  <= 1'b0;
      xmask_stage_groups_q <= '0;
    end else if (store_xmask_stage.push) begin
      xmask_stage_valid_q <= 1'b1;
      xmask_stage_key_q   <= xmask_push_key;
      if (xmask_push_fresh || xmask_stage_consume) begin
        xmask_stage_groups_q <= xmask_push_group;
      end else begin
        xmask_stage_groups_q <= xmask_stage_groups_q | xmask_push_group;
      end
    end else if (xmask_stage_consume) begin
      xmask_stage_valid_q  <= 1'b0;
      xmask_stage_groups_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned group = 0; group < NUM_CHAIN_GROUPS; group++) begin
      if (store_xmask_stage.push && xmask_push_group[group]) begin
        xmask_stage_words_q[group] <= store_xmask_stage.entry.word;
      end
    end
  end

  // BIST mask of the starting pattern
  logic [NUM_CHAINS-1:0] xmask_bist_mask;

  always_comb begin
    xmask_bist_mask = xmask_shadow_q;
    for (int unsigned group = 0; group < NUM_CHAIN_GROUPS; group++) begin
      if (xmask_stage_hit && xmask_stage_groups_q[group]) begin
        xmask_bist_mask[group*CHAIN_GROUP_W+:CHAIN_GROUP_W] = xmask_stage_words_q[group];
      end
    end
  end

  // Run pattern number of the tag, registered
  // The tag is decided two cycles before its first sample and holds, so the
  // registered number is current at every sample.
  logic [RUN_PATTERN_W-1:0] xmask_run_pattern_q;
  logic [      PATTERN_W:0] xmask_pattern_count;

  assign xmask_pattern_count = {1'b0, access_xmask_len.pattern_last} + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xmask_run_pattern_q <= '0;
    end else begin
      xmask_run_pattern_q <= RUN_PATTERN_W'(seq_unload_tag.tag.interval * xmask_pattern_count) +
          RUN_PATTERN_W'(seq_unload_tag.tag.pattern);
    end
  end

  // Manufacturing mask of the starting pattern, the highest entry wins
  logic [NUM_CHAINS-1:0] xmask_mfg_mask;

  always_comb begin
    xmask_mfg_mask = access_xmask_mfg.mask;
    for (int unsigned entry = 0; entry < MFG_OVERRIDES; entry++) begin
      for (int unsigned group = 0; group < NUM_CHAIN_GROUPS; group++) begin
        if ((MFG_OVR_COUNT_W'(entry) < access_xmask_mfg.override_count) &&
            (access_xmask_mfg.overrides[entry].pattern == xmask_run_pattern_q) &&
            (access_xmask_mfg.overrides[entry].group == GROUP_W'(group))) begin
          xmask_mfg_mask[group*CHAIN_GROUP_W+:CHAIN_GROUP_W] =
              access_xmask_mfg.overrides[entry].word;
        end
      end
    end
  end

  // Active mask
  logic [NUM_CHAINS-1:0] xmask_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xmask_active_q <= '0;
    end else if (xmask_pattern_start) begin
      xmask_active_q <= mode_mfg ? xmask_mfg_mask : xmask_bist_mask;
    end
  end

  assign xmask_compact_mask = xmask_active_q;

endmodule
