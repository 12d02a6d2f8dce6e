// Legal inputs of uvl_guard_stimulus for the mutant proofs
module uvl_stimulus_env
  import uvl_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  cfg_t                           access_unit_cfg,
    input  seq_guard_t                     seq_guard_events,
    input  seq_prpg_t                      seq_prpg_ctrl,
    input  record_head_t                   store_guard_record,
    input  occ_guard_t                     occ_guard_events,
    input  logic                           count_bist_q,
    input  logic         [SHIFT_LEN_W-1:0] count_shift_len_q,
    input  logic         [    PATTERN_W:0] count_patterns_q,
    input  logic         [ INTERVAL_W-1:0] count_interval,
    input  logic                           log_run_start,
    input  logic                           log_in_run,
    input  logic                           log_exit_run_q,
    input  logic                           log_stop_q,
    output logic                           stimulus_toggle_error_q,
    output logic                           stimulus_toggle_error_inv_q,
    output logic                           stimulus_train_error_q,
    output logic                           stimulus_train_error_inv_q
);

  // Reset in the first cycle, then every event only after a run has started
  logic power_on_q = 1'b1;
  logic rst_n_env;
  logic started_q;

  always_ff @(posedge clk) power_on_q <= 1'b0;

  assign rst_n_env = rst_n & !power_on_q;

  always_ff @(posedge clk or negedge rst_n_env) begin
    if (!rst_n_env) begin
      started_q <= 1'b0;
    end else if (log_run_start) begin
      started_q <= 1'b1;
    end
  end

  uvl_guard_stimulus u_stimulus (
      .clk                        (clk),
      .rst_n                      (rst_n_env),
      .access_unit_cfg            (access_unit_cfg),
      .seq_guard_events           (started_q ? seq_guard_events : '0),
      .seq_prpg_ctrl              (started_q ? seq_prpg_ctrl : '0),
      .store_guard_record         (store_guard_record),
      .occ_guard_events           (started_q ? occ_guard_events : '0),
      .count_bist_q               (count_bist_q),
      .count_shift_len_q          (count_shift_len_q),
      .count_patterns_q           (count_patterns_q),
      .count_interval             (count_interval),
      .log_run_start              (log_run_start),
      .log_in_run                 (log_in_run & started_q),
      .log_exit_run_q             (log_exit_run_q),
      .log_stop_q                 (log_stop_q),
      .stimulus_toggle_error_q    (stimulus_toggle_error_q),
      .stimulus_toggle_error_inv_q(stimulus_toggle_error_inv_q),
      .stimulus_train_error_q     (stimulus_train_error_q),
      .stimulus_train_error_inv_q (stimulus_train_error_inv_q)
  );

endmodule
