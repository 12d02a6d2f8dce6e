// Register view checks
module uvl_access_check
  import uvl_pkg::*;
  import uvl_tap_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             apb_psel,
    input logic                             apb_penable,
    input logic                             apb_pready,
    input logic                             apb_pslverr,
    input logic                             apb_pwrite,
    input logic                             apb_regs_valid,
    // Shared bundles, only some fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input status_t                          seq_access_status,
    input log_t                             guard_access_log,
    input cfg_t                             access_unit_cfg,
    input cfg_len_t                         access_guard_cfg_inv,
    input cmd_t                             access_unit_cmd,
    input logic            [ TP_GROUPS-1:0] access_unit_tp,
    input logic            [APB_ADDR_W-1:0] apb_paddr,
    input logic            [APB_DATA_W-1:0] apb_pwdata,
    input diag_access_t                     diag_access_status,
    input access_xmask_t                    access_xmask_mfg,
    input access_diag_t                     access_diag_pop,
    input logic                             handshake_regs_req_valid,
    input tap_access_req_t                  handshake_regs_req,
    input logic                             regs_handshake_rsp_valid,
    input tap_access_rsp_t                  regs_handshake_rsp,
    input logic                             apb_regs_error
    /* verilator lint_on UNUSEDSIGNAL */
);

  // APB
  // A setup phase that ends while the unit is still held by its reset
  // synchronizer is served one edge late, so it gets exactly one wait state.
  a_zero_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && $past(
      apb_psel && !apb_penable && rst_n
  ) |-> apb_pready);

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=> apb_pready);

  a_slverr_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  // TAP requests, each served exactly once and at most one cycle late
  a_tap_served_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      handshake_regs_req_valid && !regs_handshake_rsp_valid |=> regs_handshake_rsp_valid);

  a_tap_answer_for_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_handshake_rsp_valid |-> handshake_regs_req_valid || $past(
      handshake_regs_req_valid && !regs_handshake_rsp_valid
  ));

  a_tap_waits_for_apb :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_handshake_rsp_valid |-> !apb_regs_valid);

  // Fail FIFO pop, one cycle per accepted read of FIFO_POP that finds an
  // entry. A refused read pops nothing and returns 0.
  logic apb_pop_read;
  logic tap_pop_read;

  assign apb_pop_read = apb_regs_valid && !apb_pwrite &&
      (apb_paddr[APB_ADDR_W-1:2] == REG_FIFO_POP[APB_ADDR_W-1:2]);
  assign tap_pop_read = regs_handshake_rsp_valid && !handshake_regs_req.write &&
      (handshake_regs_req.addr[APB_ADDR_W-1:2] == REG_FIFO_POP[APB_ADDR_W-1:2]);

  a_pop_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_diag_pop.pop == (diag_access_status.head_valid &&
      ((apb_pop_read && !apb_regs_error) || (tap_pop_read && !regs_handshake_rsp.error))));

  a_refused_pop_no_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_pop_read && regs_handshake_rsp.error |-> regs_handshake_rsp.rdata == '0);

  // Configuration pair and legality
  a_cfg_inv_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_guard_cfg_inv == ~access_unit_cfg.len);

  a_cfg_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (access_unit_cfg.len.shift_len != '0) &&
      (access_unit_cfg.len.shift_len <= SHIFT_LEN_W'(CHAIN_LEN_MAX)) &&
      (access_unit_cfg.capture.stagger != 3'd7) && (access_unit_cfg.droop_limit != '0) &&
      (access_unit_cfg.wdog_qch >= WDOG_QCH_MIN) && (access_unit_cfg.wdog_otp >= WDOG_OTP_MIN) &&
      (access_unit_cfg.wdog_reset >= WDOG_RESET_MIN) &&
      (access_unit_cfg.wdog_progress >= WDOG_PROGRESS_MIN) &&
      (access_xmask_mfg.override_count <= MFG_OVR_COUNT_W'(MFG_OVERRIDES)));

  // Run lock
  a_cfg_locked_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) seq_access_status.run_active |=> $stable(
      access_unit_cfg
  ));

  a_tp_locked_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) seq_access_status.run_active |=> $stable(
      access_unit_tp
  ));

  a_mfg_locked_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) seq_access_status.run_active |=> $stable(
      access_xmask_mfg
  ));

  a_start_needs_clear_log :
  assert property (@(posedge clk) disable iff (!rst_n) access_unit_cmd.start |-> $past(
      guard_access_log.result == RESULT_NONE && !guard_access_log.error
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

  // Ownership
  // The request served in a cycle is APB's if it has one, else the TAP's.
  owner_e                  owner;
  owner_e                  served_side;
  logic                    served;
  logic                    served_write;
  logic   [APB_ADDR_W-1:0] served_addr;
  logic   [APB_DATA_W-1:0] served_wdata;
  logic                    served_error;
  logic                    served_claims;
  logic                    config_word;
  logic                    run_locked;

  assign owner = u_regs.owner_q;
  assign served = apb_regs_valid || regs_handshake_rsp_valid;
  assign served_side = apb_regs_valid ? OWNER_APB : OWNER_TAP;
  assign served_write = apb_regs_valid ? apb_pwrite : handshake_regs_req.write;
  assign served_addr = apb_regs_valid ? apb_paddr : handshake_regs_req.addr;
  assign served_wdata = apb_regs_valid ? apb_pwdata : handshake_regs_req.wdata;
  assign served_error = apb_regs_valid ? apb_regs_error : regs_handshake_rsp.error;
  assign run_locked   = access_unit_cmd.start
      || (seq_access_status.run_active && guard_access_log.result == RESULT_NONE)
      || guard_access_log.result == RESULT_RUNNING
      || guard_access_log.run_lock || guard_access_log.safe_hold;

  assign config_word = served_addr[APB_ADDR_W-1:2] inside {
      REG_MODE[APB_ADDR_W-1:2], REG_RUN[APB_ADDR_W-1:2], REG_CAPTURE[APB_ADDR_W-1:2],
      REG_DROOP[APB_ADDR_W-1:2], REG_WDOG_QCH[APB_ADDR_W-1:2], REG_WDOG_OTP[APB_ADDR_W-1:2],
      REG_WDOG_RESET[APB_ADDR_W-1:2], REG_WDOG_PROGRESS[APB_ADDR_W-1:2],
      REG_TP_ENABLE[APB_ADDR_W-1:2], REG_MFG_OVR_COUNT[APB_ADDR_W-1:2]}
      || (served_addr >= REG_MFG_MASK_BASE && served_addr < REG_MFG_MASK_BASE + 12'h40)
      || (served_addr >= REG_MFG_OVR_BASE && served_addr < REG_MFG_OVR_BASE + 12'h80
          && served_addr[3:2] != 2'd3);
  assign served_claims = served && served_write && (config_word
      || (served_addr[APB_ADDR_W-1:2] == REG_CTRL[APB_ADDR_W-1:2] && served_wdata == 32'd1));

  a_owner_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      owner inside {OWNER_NONE, OWNER_APB, OWNER_TAP});

  a_owner_through_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) owner != OWNER_NONE |=> owner == $past(
      owner
  ) || owner == OWNER_NONE);

  a_claim_by_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      served_claims && !served_error |-> (owner == served_side || owner == OWNER_NONE)
      && !run_locked);

  a_claim_owns :
  assert property (@(posedge clk) disable iff (!rst_n)
      served_claims && !served_error |=> owner == $past(
      served_side
  ));

  // Run lock, from the accepted START until RESULT leaves running
  a_run_lock_holds_config :
  assert property (@(posedge clk) disable iff (!rst_n) run_locked |=> $stable(
      access_unit_cfg
  ) && $stable(
      access_guard_cfg_inv
  ) && $stable(
      access_xmask_mfg
  ) && $stable(
      access_unit_tp
  ));

  // The guard's own lock refuses configuration writes, START and RELEASE
  // whatever the sequencer reports, and shows in STATUS.RUN_ACTIVE
  logic served_status_read;
  logic served_ctrl_write;

  assign served_status_read = served && !served_write
      && (served_addr[APB_ADDR_W-1:2] == REG_STATUS[APB_ADDR_W-1:2]);
  assign served_ctrl_write = served && served_write
      && (served_addr[APB_ADDR_W-1:2] == REG_CTRL[APB_ADDR_W-1:2]);

  a_guard_lock_refuses_config :
  assert property (@(posedge clk) disable iff (!rst_n)
      served && served_write && config_word && guard_access_log.run_lock |-> served_error);

  a_guard_lock_refuses_start :
  assert property (@(posedge clk) disable iff (!rst_n) access_unit_cmd.start |-> $past(
      !guard_access_log.run_lock && !guard_access_log.safe_hold
  ));

  a_guard_lock_refuses_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      served_ctrl_write && (served_wdata == 32'h4) && guard_access_log.run_lock |-> served_error);

  a_guard_lock_holds_config :
  assert property (@(posedge clk) disable iff (!rst_n) guard_access_log.run_lock |=> $stable(
      access_unit_cfg
  ) && $stable(
      access_guard_cfg_inv
  ) && $stable(
      access_xmask_mfg
  ) && $stable(
      access_unit_tp
  ));

  a_guard_lock_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      served_status_read && guard_access_log.run_lock |-> u_regs.rsp_rdata[2]);

  // The guard's safe state reads as a run and as isolated in STATUS
  a_safe_hold_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      served_status_read && guard_access_log.safe_hold |-> u_regs.rsp_rdata[3:2] == 2'b11);

  // LOG_CLEAR keeps its own rule under the guard's lock: with the run itself
  // over, it is accepted from APB, the owner, or either side while unowned
  logic run_itself;

  assign run_itself = u_regs.run_pending_q
      || (seq_access_status.run_active && guard_access_log.result == RESULT_NONE)
      || guard_access_log.result == RESULT_RUNNING;

  a_log_clear_beside_guard_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      served_ctrl_write && (served_wdata == 32'h8) && !run_itself
      && (served_side == OWNER_APB || owner == served_side || owner == OWNER_NONE)
      |-> !served_error);

  // A watchdog write below its minimum is refused
  logic served_wdog_short;

  assign served_wdog_short = served && served_write && (
      (served_addr[APB_ADDR_W-1:2] == REG_WDOG_QCH[APB_ADDR_W-1:2]
       && served_wdata[WDOG_W-1:0] < WDOG_QCH_MIN)
      || (served_addr[APB_ADDR_W-1:2] == REG_WDOG_OTP[APB_ADDR_W-1:2]
       && served_wdata[WDOG_W-1:0] < WDOG_OTP_MIN)
      || (served_addr[APB_ADDR_W-1:2] == REG_WDOG_RESET[APB_ADDR_W-1:2]
       && served_wdata[WDOG_W-1:0] < WDOG_RESET_MIN)
      || (served_addr[APB_ADDR_W-1:2] == REG_WDOG_PROGRESS[APB_ADDR_W-1:2]
       && served_wdata[WDOG_W-1:0] < WDOG_PROGRESS_MIN));

  a_wdog_below_minimum_refused :
  assert property (@(posedge clk) disable iff (!rst_n) served_wdog_short |-> served_error);

  // TP_ENABLE follows an accepted write, and an ownership take clears it
  logic served_tp_write;

  assign served_tp_write = served && served_write
      && (served_addr[APB_ADDR_W-1:2] == REG_TP_ENABLE[APB_ADDR_W-1:2]);

  a_tp_write_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      served_tp_write && !served_error |=> access_unit_tp == $past(
      served_wdata[TP_GROUPS-1:0]
  ));

  a_tp_cleared_by_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      served_claims && !served_error && !served_tp_write && owner == OWNER_NONE
      |=> access_unit_tp == '0);

  // A refused request changes nothing
  a_refused_changes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) served && served_error |=> $stable(
      access_unit_cfg
  ) && $stable(
      access_guard_cfg_inv
  ) && $stable(
      access_xmask_mfg
  ) && $stable(
      access_unit_tp
  ) && $stable(
      owner
  ) && access_unit_cmd == '0);

  a_refused_pops_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      served && served_error |-> !access_diag_pop.pop);

endmodule
