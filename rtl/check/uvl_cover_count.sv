// Guard count cover points
module uvl_cover_count
  import uvl_pkg::*;
#(
    parameter int unsigned INTERVAL_COUNT_W = INTERVAL_W + 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             count_index_bad,
    input logic      [      INTERVAL_W-1:0] count_record_index_q,
    input logic      [INTERVAL_COUNT_W-1:0] count_commits_q,
    input logic                             count_checking,
    input logic                             count_bist_q,
    input logic                             count_capture_start_q,
    input logic                             count_shift_pulse_q,
    input logic                             log_run_start,
    // Only the step and the hold groups are read
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_prpg_t                        seq_prpg_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             count_toggle_error_q,
    input logic                             count_train_error_q,
    input logic                             count_tp_retry_commit,
    input logic                             count_tp_commit_edge
);

  // Test-point commit edge placed at a retry's or re-run's first shift
  c_tp_retry_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_shift_pulse_q && count_tp_retry_commit && count_tp_commit_edge);

  // A stuck top index bit repeats records 0 to 7 from the ninth interval on
  c_index_repeat :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_index_bad && (count_commits_q == INTERVAL_COUNT_W'(8)) && (count_record_index_q == '0));

  // Low-toggle check: a held step compared, and a difference found
  c_toggle_held_step :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_checking && seq_prpg_ctrl.step && (seq_prpg_ctrl.hold_groups != '0));
  c_toggle_error :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(count_toggle_error_q));

  // Capture-train check: a train closed by the next shift in each mode, and a
  // difference found
  logic train_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_open_q <= 1'b0;
    end else if (log_run_start || count_shift_pulse_q) begin
      train_open_q <= 1'b0;
    end else if (count_capture_start_q) begin
      train_open_q <= 1'b1;
    end
  end

  c_train_checked_bist :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_checking && train_open_q && count_shift_pulse_q && count_bist_q);
  c_train_checked_mfg :
  cover property (@(posedge clk) disable iff (!rst_n)
      count_checking && train_open_q && count_shift_pulse_q && !count_bist_q);
  c_train_error :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(count_train_error_q));

endmodule
