// Backstop and run record cover points
module uvl_cover_backstop
  import uvl_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    // Only a few fields of each bundle are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cmd_t        access_unit_cmd,
    input guard_isol_t guard_isol_force,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        backstop_armed,
    input logic        shadow_record_error_q,
    input logic        shadow_exit_inv_q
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

endmodule
