// Signature register with per-pattern snapshot and parity duplicate
//
// Every valid unload word is folded into the 64-bit MISR, which starts from
// zero at the first shift of an interval and of each diagnostic re-run pattern.
// The last shift of every pattern takes a tagged snapshot for the guard and the
// diagnostics. A parity predicted from the MISR's own next-state equations and
// the compactor's word parity follows both registers, and a mismatch is latched
// as an error until reset, together with the compactor's own check error and
// a parity check of the snapshot tag. In manufacturing mode the MISR stays
// idle, but the error still latches.
module uvl_misr
  import uvl_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  mode_e         access_misr_mode,
    input  compact_misr_t compact_misr_data,
    output misr_guard_t   misr_guard_sig
);

  localparam logic MISR_POLY_PARITY = ^MISR_POLY;

  logic                  misr_fold;
  logic                  misr_fold_start;
  logic                  misr_fold_last;
  logic     [MISR_W-1:0] misr_signature_q;
  logic     [MISR_W-1:0] misr_signature_base;
  logic     [MISR_W-1:0] misr_signature_d;
  logic                  misr_parity_q;
  logic                  misr_parity_base;
  logic                  misr_parity_d;
  logic                  misr_parity_actual;
  logic                  misr_parity_error_q;
  logic                  misr_snapshot_valid_q;
  logic     [MISR_W-1:0] misr_snapshot_q;
  logic                  misr_snapshot_parity_q;
  logic                  misr_snapshot_parity_actual;
  win_tag_t              misr_snapshot_tag_q;
  logic                  misr_snapshot_tag_parity_q;
  logic                  misr_snapshot_tag_error;

  assign misr_fold = compact_misr_data.valid & compact_misr_data.tag.unload_valid
                   & (access_misr_mode == MODE_BIST);
  assign misr_fold_start = compact_misr_data.tag.slot_first
                         & (compact_misr_data.tag.pattern_first | compact_misr_data.tag.diag);
  assign misr_fold_last = compact_misr_data.tag.slot_last;

  // Fold
  assign misr_signature_base = misr_fold_start ? '0 : galois_step(misr_signature_q, MISR_POLY);
  assign misr_signature_d = misr_signature_base ^ compact_misr_data.data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misr_signature_q <= '0;
    end else if (misr_fold) begin
      misr_signature_q <= misr_signature_d;
    end
  end

  // Parity prediction
  // The step changes the parity by bit 63 times (1 XOR polynomial parity),
  // and the fold adds the parity of the input word. That parity is taken from
  // the compactor's group parity tree rather than from the word, so a fault
  // in the column XOR trees also separates the pair.
  assign misr_parity_base = misr_fold_start
                          ? 1'b0
                          : misr_parity_q ^ (misr_signature_q[MISR_W-1] & ~MISR_POLY_PARITY);
  assign misr_parity_d = misr_parity_base ^ compact_misr_data.parity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misr_parity_q <= 1'b0;
    end else if (misr_fold) begin
      misr_parity_q <= misr_parity_d;
    end
  end

  // Parity check, sticky until reset
  // The snapshot is read in the cycle after its load, so its own check is
  // what catches a fault in its hold path.
  assign misr_parity_actual          = ^misr_signature_q;
  assign misr_snapshot_parity_actual = ^misr_snapshot_q;
  assign misr_snapshot_tag_error     = (^misr_snapshot_tag_q) ^ misr_snapshot_tag_parity_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misr_parity_error_q <= 1'b0;
    end else if (misr_parity_actual != misr_parity_q) begin
      misr_parity_error_q <= 1'b1;
    end else if (misr_snapshot_parity_actual != misr_snapshot_parity_q) begin
      misr_parity_error_q <= 1'b1;
    end else if (misr_snapshot_tag_error || compact_misr_data.check_error) begin
      misr_parity_error_q <= 1'b1;
    end
  end

  // Pattern snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misr_snapshot_valid_q <= 1'b0;
    end else begin
      misr_snapshot_valid_q <= misr_fold & misr_fold_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misr_snapshot_q            <= '0;
      misr_snapshot_parity_q     <= 1'b0;
      misr_snapshot_tag_q        <= '0;
      misr_snapshot_tag_parity_q <= 1'b0;
    end else if (misr_fold && misr_fold_last) begin
      misr_snapshot_q            <= misr_signature_d;
      misr_snapshot_parity_q     <= misr_parity_d;
      misr_snapshot_tag_q        <= compact_misr_data.tag;
      misr_snapshot_tag_parity_q <= compact_misr_data.tag_parity;
    end
  end

  assign misr_guard_sig.sig_valid    = misr_snapshot_valid_q;
  assign misr_guard_sig.signature    = misr_snapshot_q;
  assign misr_guard_sig.tag          = misr_snapshot_tag_q;
  assign misr_guard_sig.parity_error = misr_parity_error_q;

endmodule
