// Register view checks
module uvl_access_check
  import uvl_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     apb_psel,
    input logic     apb_penable,
    input logic     apb_pready,
    input logic     apb_pslverr,
    input logic     tap_tdo_en,
    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input status_t  seq_access_status,
    input log_t     guard_access_log,
    input cfg_t     access_unit_cfg,
    input cfg_len_t access_guard_cfg_inv,
    input cmd_t     access_unit_cmd
    /* verilator lint_on UNUSEDSIGNAL */
);

  // APB
  a_zero_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && $past(
      apb_psel && !apb_penable
  ) |-> apb_pready);

  a_slverr_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  a_tap_off :
  assert property (@(posedge clk) disable iff (!rst_n) !tap_tdo_en);

  // Configuration pair and legality
  a_cfg_inv_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_guard_cfg_inv == ~access_unit_cfg.len);

  a_cfg_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (access_unit_cfg.len.shift_len != '0) &&
      (access_unit_cfg.len.shift_len <= SHIFT_LEN_W'(CHAIN_LEN_MAX)) &&
      (access_unit_cfg.capture.stagger != 3'd7) && (access_unit_cfg.droop_limit != '0) &&
      (access_unit_cfg.wdog_qch != '0) && (access_unit_cfg.wdog_otp != '0) &&
      (access_unit_cfg.wdog_reset != '0) && (access_unit_cfg.wdog_progress != '0));

  // Run lock
  a_cfg_locked_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) seq_access_status.run_active |=> $stable(
      access_unit_cfg
  ));

  a_start_needs_clear_log :
  assert property (@(posedge clk) disable iff (!rst_n) access_unit_cmd.start |-> $past(
      guard_access_log.result == RESULT_NONE
  ));

  a_start_outside_run :
  assert property (@(posedge clk) disable iff (!rst_n) access_unit_cmd.start |-> $past(
      !seq_access_status.run_active
  ));

  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) access_unit_cmd.start |=> !access_unit_cmd.start);

  a_no_start_with_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(access_unit_cmd.start && (access_unit_cmd.log_clear || access_unit_cmd.abort)));

endmodule
