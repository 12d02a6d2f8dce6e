// Backstop, run record and carried wait cover points
module uvl_cover_backstop
  import uvl_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    // Only a few fields of each bundle are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_t                       access_unit_cmd,
    input guard_isol_t                guard_isol_force,
    input isol_guard_t                isol_guard_status,
    input store_guard_t               store_guard_status,
    input logic         [CAUSE_W-1:0] check_cause,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       log_run_start,
    input logic                       log_in_run,
    input logic                       backstop_armed,
    input logic                       shadow_record_error_q,
    input logic                       shadow_exit_inv_q
);

  // LOG_CLEAR refused while the backstop counts and in the safe state
  c_log_clear_armed :
  cover property (@(posedge clk) disable iff (!rst_n)
      access_unit_cmd.log_clear && backstop_armed && !guard_isol_force.force_safe);
  c_log_clear_safe :
  cover property (@(posedge clk) disable iff (!rst_n)
      access_unit_cmd.log_clear && guard_isol_force.force_safe);

  // The two forms of the run record disagree
  c_record_split :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(shadow_record_error_q));

  // The second copy orders the exit for forms that split in a run
  c_record_exit :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(shadow_exit_inv_q));

  // Wait for the ports before the request, ended by the request or by the
  // Q-channel timeout
  c_ready_wait_request :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(
      isol_guard_status.ready_wait
  ) && isol_guard_status.qch_wait);
  c_ready_wait_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      isol_guard_status.ready_wait && check_cause[CAUSE_TIMEOUT_QCH]);

  // A run that starts behind an OTP read of the run before, and one that
  // times out on it before issuing a read of its own
  logic otp_issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otp_issued_q <= 1'b0;
    end else if (log_run_start) begin
      otp_issued_q <= 1'b0;
    end else if (store_guard_status.otp_issue) begin
      otp_issued_q <= 1'b1;
    end
  end

  c_otp_wait_at_start :
  cover property (@(posedge clk) disable iff (!rst_n) log_run_start && store_guard_status.otp_wait);
  c_otp_carried_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      log_in_run && !otp_issued_q && check_cause[CAUSE_TIMEOUT_OTP]);

endmodule
