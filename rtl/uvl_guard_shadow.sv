// Second copy of the log's cause path, for error rail B
//
// The log keeps the causes, the compare valid and the run mode once, in true
// form. We keep a second copy of each in complemented flops built from the
// raw inputs: the compare valid from the MISR strobe, the mode from the
// complemented configuration, the causes from the complemented check flops,
// and a sticky cause vector with its own LOG_CLEAR filter. Rail B takes its
// compare fail from this copy, so a stuck node on the log's side still leaves
// rail B reporting. Every cycle both copies are compared, and any difference
// is raised as a split, which the log records as the rails cause. We also keep
// the second form of the run record, complemented, with our own view of the
// run, gate bits [2:0] of RESULT with it, and order the exit if the two forms
// split in a run.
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
    input seq_guard_t  seq_guard_events,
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

    // Run end and the log's form of the run record
    input logic    log_run_stale,
    input logic    backstop_log_safe,
    input logic    log_record_q,
    input result_e log_result_class,
    input logic    health_idle_error_inv_q,

    output logic               shadow_compare_fail,
    output logic [CAUSE_W-1:0] shadow_cause_inv_q,
    output logic               shadow_split_q,
    output logic               shadow_record_inv_q,
    output logic [        2:0] shadow_result_low,
    output logic               shadow_record_error_q,
    output logic               shadow_record_error_inv_q,
    output logic               shadow_exit_inv_q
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

  // Run tracking and record, complemented
  logic               shadow_run_idle_q;
  logic               shadow_running_inv_q;
  logic               shadow_run_seen_inv_q;
  logic               shadow_ending_inv_q;
  logic               shadow_in_run;
  logic               shadow_run_end;
  logic               shadow_record_start_inv_q;
  logic               shadow_record_split;
  logic               shadow_result_good;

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

  // Run tracking
  // The same rules as the log's, on our own registered run_active and our own
  // flops, so the run ends here at the same edge in a healthy block. The
  // progress timeout comes from the complemented check flop.
  assign shadow_in_run = !shadow_running_inv_q && shadow_ending_inv_q;
  assign shadow_run_end = shadow_in_run
                        && ((!shadow_run_seen_inv_q && shadow_run_idle_q)
                            || (shadow_run_seen_inv_q && !check_cause_inv[CAUSE_TIMEOUT_PROGRESS])
                            || log_run_stale || backstop_log_safe);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_run_idle_q <= 1'b1;
    end else begin
      shadow_run_idle_q <= !seq_guard_events.run_active;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_running_inv_q  <= 1'b1;
      shadow_run_seen_inv_q <= 1'b1;
      shadow_ending_inv_q   <= 1'b1;
    end else if (access_unit_cmd.start) begin
      shadow_running_inv_q  <= 1'b0;
      shadow_run_seen_inv_q <= 1'b1;
      shadow_ending_inv_q   <= 1'b1;
    end else if (!shadow_ending_inv_q) begin
      shadow_running_inv_q  <= 1'b1;
      shadow_run_seen_inv_q <= 1'b1;
      shadow_ending_inv_q   <= 1'b1;
    end else begin
      if (!shadow_running_inv_q && !shadow_run_idle_q) begin
        shadow_run_seen_inv_q <= 1'b0;
      end
      if (shadow_run_end) begin
        shadow_ending_inv_q <= 1'b0;
      end
    end
  end

  // Run record, second form, low when set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_record_start_inv_q <= 1'b1;
      shadow_record_inv_q       <= 1'b1;
    end else if (access_unit_cmd.start) begin
      shadow_record_start_inv_q <= 1'b0;
      shadow_record_inv_q       <= 1'b1;
    end else if (!shadow_record_start_inv_q && !shadow_ending_inv_q) begin
      shadow_record_start_inv_q <= 1'b1;
      shadow_record_inv_q       <= 1'b0;
    end else if (shadow_clear) begin
      shadow_record_inv_q <= 1'b1;
    end
  end

  // Forms that disagree are cause 21, held until rst_n
  assign shadow_record_split = log_record_q == shadow_record_inv_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_record_error_q     <= 1'b0;
      shadow_record_error_inv_q <= 1'b1;
    end else begin
      shadow_record_error_q     <= shadow_record_error_q || shadow_record_split;
      shadow_record_error_inv_q <= shadow_record_error_inv_q && !shadow_record_split;
    end
  end

  // Exit order for forms that split in a run
  // A log whose ending flop has stuck at 1 has stopped tracking the run and
  // orders no exit, so we order it while our own tracking shows the run.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_exit_inv_q <= 1'b1;
    end else if (access_unit_cmd.start || !shadow_in_run) begin
      shadow_exit_inv_q <= 1'b1;
    end else if (shadow_record_split) begin
      shadow_exit_inv_q <= 1'b0;
    end
  end

  // Bits [2:0] of RESULT
  // A good class shows its own bits only with both forms set, and BIST fault
  // otherwise. The idle check turns a running code into BIST fault here,
  // apart from the log's running and ending flops, which it checks.
  assign shadow_result_good = log_result_class[3] && !shadow_record_inv_q && log_record_q;

  always_comb begin
    if (!health_idle_error_inv_q && (log_result_class == RESULT_RUNNING)) begin
      shadow_result_low = RESULT_BIST_FAULT[2:0];
    end else if (log_result_class[3] && !shadow_result_good) begin
      shadow_result_low = RESULT_BIST_FAULT[2:0];
    end else begin
      shadow_result_low = log_result_class[2:0];
    end
  end

endmodule
