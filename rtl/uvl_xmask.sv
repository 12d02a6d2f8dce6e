// Per-chain X-mask with shadow, override stage and active register
//
// The sequencer commits an interval's mask base into the shadow during the
// load side of the interval. The active mask takes the shadow, through the
// per-pattern override stage, on the sample that carries the first shift of
// the interval's first unloaded pattern, so the data registered by that
// sample in uvl_compact already sees the new mask. The load side never
// touches the active mask.
module uvl_xmask
  import uvl_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  seq_xmask_t                   seq_xmask_base,
    input  seq_unload_t                  seq_unload_tag,
    output logic        [NUM_CHAINS-1:0] xmask_compact_mask
);


  typedef struct packed {
    logic                     valid;
    logic [PATTERN_W-1:0]     pattern;
    logic [GROUP_W-1:0]       group;
    logic [CHAIN_GROUP_W-1:0] word;
  } override_entry_t;

  logic            [NUM_CHAINS-1:0] xmask_shadow_q;
  override_entry_t                  xmask_override_entry_d;
  override_entry_t                  xmask_override_entry_q;
  logic                             xmask_override_load;
  logic                             xmask_override_hit;
  logic                             xmask_override_restore_q;
  logic            [NUM_CHAINS-1:0] xmask_override_mask;
  logic                             xmask_pattern_start;
  logic                             xmask_interval_switch;
  logic                             xmask_active_load;
  logic            [NUM_CHAINS-1:0] xmask_active_q;

  // Shadow of the interval base
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xmask_shadow_q <= '0;
    end else if (seq_xmask_base.commit) begin
      xmask_shadow_q <= seq_xmask_base.mask;
    end
  end

  // Per-pattern override stage
  // Override entries have no source in this build, so the entry register
  // stays invalid and the stage passes the shadow through unchanged.
  assign xmask_override_load    = 1'b0;
  assign xmask_override_entry_d = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xmask_override_entry_q <= '0;
    end else if (xmask_override_load) begin
      xmask_override_entry_q <= xmask_override_entry_d;
    end
  end

  assign xmask_pattern_start = seq_unload_tag.sample
                             & seq_unload_tag.tag.unload_valid
                             & seq_unload_tag.tag.slot_first;
  assign xmask_interval_switch = xmask_pattern_start & seq_unload_tag.tag.pattern_first;
  assign xmask_override_hit = xmask_override_entry_q.valid
                            & (xmask_override_entry_q.pattern == seq_unload_tag.tag.pattern);

  always_comb begin
    xmask_override_mask = xmask_shadow_q;
    for (int unsigned group = 0; group < NUM_CHAIN_GROUPS; group++) begin
      if (xmask_override_hit && (xmask_override_entry_q.group == GROUP_W'(group))) begin
        xmask_override_mask[group*CHAIN_GROUP_W+:CHAIN_GROUP_W] = xmask_override_entry_q.word;
      end
    end
  end

  // An override is undone at the next pattern start by reloading from the
  // shadow, which still holds the base of the interval being unloaded because
  // the next commit only comes after that interval's last unload.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xmask_override_restore_q <= 1'b0;
    end else if (xmask_pattern_start) begin
      xmask_override_restore_q <= xmask_override_hit;
    end
  end

  // Active mask
  assign xmask_active_load = xmask_interval_switch
                           | (xmask_pattern_start & (xmask_override_hit | xmask_override_restore_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xmask_active_q <= '0;
    end else if (xmask_active_load) begin
      xmask_active_q <= xmask_override_mask;
    end
  end

  assign xmask_compact_mask = xmask_active_q;

endmodule
