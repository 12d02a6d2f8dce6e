// Second copy of the log's cause path, for error rail B
//
// The log keeps the causes, the compare valid and the run mode once, in true
// form. We keep a second copy of each in complemented flops built from the
// raw inputs: the compare valid from the MISR strobe, the mode from the
// complemented configuration, the causes from the complemented check flops,
// and a sticky cause vector with its own LOG_CLEAR filter. Rail B takes its
// compare fail from this copy, so a stuck node on the log's side still leaves
// rail B reporting. Every cycle both copies are compared, and any difference
// is raised as a split, which the log records as the rails cause.
(* keep_hierarchy *)
module uvl_guard_shadow
  import uvl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_len_t    access_guard_cfg_inv,
    input cmd_t        access_unit_cmd,
    input misr_guard_t misr_guard_sig,
    /* verilator lint_on UNUSEDSIGNAL */

    // Tree B root and the complemented check flops
    input logic               compare_rail_b_fail_q2,
    input logic [CAUSE_W-1:0] check_cause_inv,

    // The log's copy
    input logic [CAUSE_W-1:0] check_cause,
    input logic               compare_valid_q1,
    input logic               compare_valid_q2,
    input logic [CAUSE_W-1:0] log_cause_new,
    input logic [CAUSE_W-1:0] log_cause_q,
    input logic               log_mode_bist,

    output logic               shadow_compare_fail,
    output logic [CAUSE_W-1:0] shadow_cause_inv_q,
    output logic               shadow_split_q
);

  // Compare valid, low for a compare
  logic               shadow_valid_n_q1;
  logic               shadow_valid_n_q2;
  logic               shadow_bist_q;

  // Causes, low for a cause
  logic               shadow_clear;
  logic               shadow_clear_stuck_q;
  logic [CAUSE_W-1:0] shadow_cause_new_inv;

  // Cross-check
  logic               shadow_check_split;
  logic               shadow_cause_split;
  logic               shadow_valid_split;
  logic               shadow_mode_split;

  // Compare valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_n_q1 <= 1'b1;
      shadow_valid_n_q2 <= 1'b1;
    end else begin
      shadow_valid_n_q1 <= !misr_guard_sig.sig_valid || !misr_guard_sig.tag.pattern_last;
      shadow_valid_n_q2 <= shadow_valid_n_q1;
    end
  end

  // Run mode, the complemented copy holds MODE_MFG in a BIST run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_bist_q <= 1'b1;
    end else if (access_unit_cmd.start) begin
      shadow_bist_q <= access_guard_cfg_inv.mode == MODE_MFG;
    end
  end

  // Every compare of a BIST run counts here, those of a diagnostic re-run
  // included. A re-run follows a final fail, which has set the error already.
  assign shadow_compare_fail = !shadow_valid_n_q2 && compare_rail_b_fail_q2 && shadow_bist_q;

  // Sticky causes
  uvl_guard_clear #(
      .INVERTED(1'b1)
  ) u_clear (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_request(access_unit_cmd.log_clear),
      .clear_accept (shadow_clear),
      .clear_stuck_q(shadow_clear_stuck_q)
  );

  assign shadow_cause_new_inv = ~log_cause_new & check_cause_inv
                              & ~(CAUSE_W'(shadow_clear_stuck_q) << CAUSE_RAILS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_cause_inv_q <= '1;
    end else if (shadow_clear) begin
      shadow_cause_inv_q <= shadow_cause_new_inv;
    end else begin
      shadow_cause_inv_q <= shadow_cause_inv_q & shadow_cause_new_inv;
    end
  end

  // Cross-check of the two copies
  assign shadow_check_split = (check_cause ^ check_cause_inv) != '1;
  assign shadow_cause_split = (log_cause_q ^ shadow_cause_inv_q) != '1;
  assign shadow_valid_split = (compare_valid_q1 == shadow_valid_n_q1)
                            || (compare_valid_q2 == shadow_valid_n_q2);
  assign shadow_mode_split = log_mode_bist != shadow_bist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_split_q <= 1'b0;
    end else begin
      shadow_split_q <= shadow_check_split || shadow_cause_split || shadow_valid_split
                     || shadow_mode_split;
    end
  end

endmodule
