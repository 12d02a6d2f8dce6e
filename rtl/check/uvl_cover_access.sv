// Register file cover points
module uvl_cover_access
  import uvl_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        apb_req_valid,
    input logic                        apb_req_write,
    input logic       [APB_ADDR_W-1:0] apb_req_addr,
    input logic       [APB_DATA_W-1:0] apb_req_wdata,
    input logic                        tap_req_valid,
    input logic                        tap_req_write,
    input logic       [APB_ADDR_W-1:0] tap_req_addr,
    input logic       [APB_DATA_W-1:0] tap_req_wdata,
    input logic                        tap_wait_q,
    input logic                        claim,
    input requester_e                  req_requester,
    input logic                        pop,
    input logic                        req_valid,
    input logic                        req_write,
    input logic       [APB_ADDR_W-1:0] req_addr,
    input logic                        rsp_error,
    input logic                        run_active,
    input logic                        run_pending_q,
    input logic                        may_own,
    input logic                        req_config,
    input logic                        config_legal,
    // Only some bits and fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [APB_DATA_W-1:0] req_wdata,
    input cmd_t                        cmd_served,
    input status_t                     seq_access_status,
    input log_t                        guard_access_log
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [APB_DATA_W-1:0] CtrlStart = APB_DATA_W'(1);

  logic apb_start;
  logic tap_start;

  assign apb_start = apb_req_valid && apb_req_write && (apb_req_addr == REG_CTRL)
      && (apb_req_wdata == CtrlStart);
  assign tap_start = (tap_req_valid || tap_wait_q) && tap_req_write && (tap_req_addr == REG_CTRL)
      && (tap_req_wdata == CtrlStart);

  // Ownership and starts from each side
  c_claim_apb :
  cover property (@(posedge clk) disable iff (!rst_n) claim && (req_requester == REQUESTER_APB));
  c_claim_tap :
  cover property (@(posedge clk) disable iff (!rst_n) claim && (req_requester == REQUESTER_TAP));
  c_start_apb :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_served.start && (cmd_served.requester == REQUESTER_APB));
  c_start_tap :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_served.start && (cmd_served.requester == REQUESTER_TAP));

  // APB and TAP start requests meet in one cycle
  c_same_cycle_start :
  cover property (@(posedge clk) disable iff (!rst_n) apb_start && tap_start);

  // Watchdog minimums and TP_ENABLE
  logic req_config_write;
  logic req_wdog_short;
  logic req_tp_write;

  assign req_config_write = req_valid && req_write;
  assign req_wdog_short = req_config_write && (
      ((req_addr == REG_WDOG_QCH) && (req_wdata[WDOG_W-1:0] < WDOG_QCH_MIN))
      || ((req_addr == REG_WDOG_OTP) && (req_wdata[WDOG_W-1:0] < WDOG_OTP_MIN))
      || ((req_addr == REG_WDOG_RESET) && (req_wdata[WDOG_W-1:0] < WDOG_RESET_MIN))
      || ((req_addr == REG_WDOG_PROGRESS) && (req_wdata[WDOG_W-1:0] < WDOG_PROGRESS_MIN)));
  assign req_tp_write = req_config_write && (req_addr == REG_TP_ENABLE);

  c_wdog_below_minimum_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      req_wdog_short && rsp_error && may_own && !run_active);
  c_tp_write_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) req_tp_write && !rsp_error);
  c_tp_refused_run_lock :
  cover property (@(posedge clk) disable iff (!rst_n)
      req_tp_write && rsp_error && may_own && run_active);
  c_tp_refused_non_owner :
  cover property (@(posedge clk) disable iff (!rst_n)
      req_tp_write && rsp_error && !may_own && !run_active);

  // The guard's lock alone, with the sequencer's report low and RESULT not
  // running, refuses a legal write from a side that may own the block
  logic guard_lock_alone;

  assign guard_lock_alone = guard_access_log.run_lock && !run_pending_q
      && !seq_access_status.run_active && (guard_access_log.result != RESULT_RUNNING);

  c_config_refused_guard_lock :
  cover property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_write && req_config && rsp_error && may_own && config_legal
      && guard_lock_alone);
  c_log_clear_in_guard_lock :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_served.log_clear && guard_lock_alone);

  // FIFO popped while the run goes on
  c_pop_live :
  cover property (@(posedge clk) disable iff (!rst_n) pop && seq_access_status.run_active);

endmodule
