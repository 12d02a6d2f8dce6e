// Ownership, run lock and refusal proof wrapper for the register file
module uvl_access_formal
  import uvl_pkg::*;
(
    input logic                            clk,
    input logic                            rst_release,
    input logic                            apb_req_valid,
    input logic                            apb_req_write,
    input logic           [APB_ADDR_W-1:0] apb_req_addr,
    input logic           [APB_DATA_W-1:0] apb_req_wdata,
    input logic                            tap_new,
    input logic                            tap_new_write,
    input logic           [APB_ADDR_W-1:0] tap_new_addr,
    input logic           [APB_DATA_W-1:0] tap_new_wdata,
    input logic                            run_end_free,
    input result_e                         result_free,
    input status_t                         status_free,
    input log_t                            log_free,
    input store_guard_t                    store_free,
    input diag_access_t                    diag_free,
    input stream_status_t                  stream_free
);

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    rst_n  <= rst_n || rst_release;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // APB serves one transfer in two cycles
  logic apb_req_valid_past_q;

  always_ff @(posedge clk) begin
    apb_req_valid_past_q <= apb_req_valid && rst_n;
  end

  always_comb begin
    assume (!(apb_req_valid && apb_req_valid_past_q));
  end

  // The handshake offers one TAP request at a time and holds its fields
  logic                  tap_req_valid;
  logic                  tap_pending_q;
  logic                  tap_write_q;
  logic [APB_ADDR_W-1:0] tap_addr_q;
  logic [APB_DATA_W-1:0] tap_wdata_q;
  logic                  tap_rsp_valid;
  logic                  tap_rsp_error;
  logic [APB_DATA_W-1:0] tap_rsp_rdata;
  logic                  tap_write;
  logic [APB_ADDR_W-1:0] tap_addr;
  logic [APB_DATA_W-1:0] tap_wdata;

  assign tap_req_valid = tap_new && !tap_pending_q;
  assign tap_write     = tap_req_valid ? tap_new_write : tap_write_q;
  assign tap_addr      = tap_req_valid ? tap_new_addr : tap_addr_q;
  assign tap_wdata     = tap_req_valid ? tap_new_wdata : tap_wdata_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_pending_q <= 1'b0;
    end else if (tap_req_valid || tap_rsp_valid) begin
      tap_pending_q <= !tap_rsp_valid;
    end
    if (tap_req_valid) begin
      tap_write_q <= tap_new_write;
      tap_addr_q  <= tap_new_addr;
      tap_wdata_q <= tap_new_wdata;
    end
  end

  // A run as the sequencer and the guard show it: active from the cycle after
  // an accepted START until it ends, with RESULT at running meanwhile
  cmd_t    access_unit_cmd;
  logic    run_q;
  status_t status;
  log_t    log;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= access_unit_cmd.start || (run_q && !run_end_free);
    end
  end

  always_comb begin
    status            = status_free;
    status.run_active = run_q;
    log               = log_free;
    log.result        = run_q ? RESULT_RUNNING : result_free;
    assume (result_free != RESULT_RUNNING);
  end

  logic                          apb_rsp_error;
  logic          [         31:0] apb_rsp_rdata;
  cfg_t                          access_unit_cfg;
  cfg_len_t                      access_guard_cfg_inv;
  logic          [TP_GROUPS-1:0] access_unit_tp;
  access_xmask_t                 access_xmask_mfg;
  access_diag_t                  access_diag_pop;

  uvl_access_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_req_valid       (apb_req_valid),
      .apb_req_write       (apb_req_write),
      .apb_req_addr        (apb_req_addr),
      .apb_req_wdata       (apb_req_wdata),
      .apb_rsp_error       (apb_rsp_error),
      .apb_rsp_rdata       (apb_rsp_rdata),
      .tap_req_valid       (tap_req_valid),
      .tap_req_write       (tap_write),
      .tap_req_addr        (tap_addr),
      .tap_req_wdata       (tap_wdata),
      .tap_rsp_valid       (tap_rsp_valid),
      .tap_rsp_error       (tap_rsp_error),
      .tap_rsp_rdata       (tap_rsp_rdata),
      .seq_access_status   (status),
      .guard_access_log    (log),
      .store_access_status (store_free),
      .diag_access_status  (diag_free),
      .store_access_stream (stream_free),
      .access_unit_cfg     (access_unit_cfg),
      .access_guard_cfg_inv(access_guard_cfg_inv),
      .access_unit_cmd     (access_unit_cmd),
      .access_unit_tp      (access_unit_tp),
      .access_xmask_mfg    (access_xmask_mfg),
      .access_diag_pop     (access_diag_pop)
  );

  // The request served in this cycle
  logic                        served;
  requester_e                  served_requester;
  logic                        served_write;
  logic       [APB_ADDR_W-1:0] served_addr;
  logic       [APB_DATA_W-1:0] served_wdata;
  logic                        served_error;
  logic                        config_word;
  logic                        ctrl_word;
  logic                        claims;
  owner_e                      owner_now;
  owner_e                      served_side;
  logic                        locked;

  assign served = apb_req_valid || tap_rsp_valid;
  assign served_requester = apb_req_valid ? REQUESTER_APB : REQUESTER_TAP;
  assign served_write = apb_req_valid ? apb_req_write : tap_write;
  assign served_addr = apb_req_valid ? apb_req_addr : tap_addr;
  assign served_wdata = apb_req_valid ? apb_req_wdata : tap_wdata;
  assign served_error = apb_rsp_error;
  assign owner_now = u_regs.owner_q;
  assign served_side = (served_requester == REQUESTER_TAP) ? OWNER_TAP : OWNER_APB;
  assign locked = run_q || access_unit_cmd.start;

  // Configuration words and START
  assign config_word = served_addr[APB_ADDR_W-1:2] inside {
      REG_MODE[APB_ADDR_W-1:2], REG_RUN[APB_ADDR_W-1:2], REG_CAPTURE[APB_ADDR_W-1:2],
      REG_DROOP[APB_ADDR_W-1:2], REG_WDOG_QCH[APB_ADDR_W-1:2], REG_WDOG_OTP[APB_ADDR_W-1:2],
      REG_WDOG_RESET[APB_ADDR_W-1:2], REG_WDOG_PROGRESS[APB_ADDR_W-1:2],
      REG_TP_ENABLE[APB_ADDR_W-1:2]}
      || (served_addr >= REG_MFG_MASK_BASE && served_addr < REG_MFG_MASK_BASE + 12'h40)
      || served_addr[APB_ADDR_W-1:2] == REG_MFG_OVR_COUNT[APB_ADDR_W-1:2]
      || (served_addr >= REG_MFG_OVR_BASE && served_addr < REG_MFG_OVR_BASE + 12'h80
          && served_addr[3:2] != 2'd3);
  assign ctrl_word = served_addr[APB_ADDR_W-1:2] == REG_CTRL[APB_ADDR_W-1:2];
  assign claims = served && served_write && (config_word || (ctrl_word && served_wdata == 32'd1));

  // Watchdog writes below their minimums and TP_ENABLE writes
  logic wdog_short;
  logic tp_write;

  assign wdog_short = served && served_write && (
      (served_addr[APB_ADDR_W-1:2] == REG_WDOG_QCH[APB_ADDR_W-1:2]
       && served_wdata[15:0] < WDOG_QCH_MIN)
      || (served_addr[APB_ADDR_W-1:2] == REG_WDOG_OTP[APB_ADDR_W-1:2]
       && served_wdata[15:0] < WDOG_OTP_MIN)
      || (served_addr[APB_ADDR_W-1:2] == REG_WDOG_RESET[APB_ADDR_W-1:2]
       && served_wdata[15:0] < WDOG_RESET_MIN)
      || (served_addr[APB_ADDR_W-1:2] == REG_WDOG_PROGRESS[APB_ADDR_W-1:2]
       && served_wdata[15:0] < WDOG_PROGRESS_MIN));
  assign tp_write = served && served_write
      && served_addr[APB_ADDR_W-1:2] == REG_TP_ENABLE[APB_ADDR_W-1:2];

  // Values of the previous cycle
  logic                          past_valid_q;
  logic                          past_served_q;
  logic                          past_error_q;
  logic                          past_claims_q;
  logic                          past_locked_q;
  owner_e                        past_owner_q;
  owner_e                        past_side_q;
  cfg_t                          past_cfg_q;
  cfg_len_t                      past_cfg_inv_q;
  access_xmask_t                 past_mfg_q;
  logic          [TP_GROUPS-1:0] past_tp_q;
  logic                          past_wdog_short_q;
  logic                          past_tp_write_q;
  logic          [TP_GROUPS-1:0] past_tp_wdata_q;

  always_ff @(posedge clk) begin
    past_valid_q      <= rst_n;
    past_served_q     <= served;
    past_error_q      <= served_error;
    past_claims_q     <= claims;
    past_locked_q     <= locked;
    past_owner_q      <= owner_now;
    past_side_q       <= served_side;
    past_cfg_q        <= access_unit_cfg;
    past_cfg_inv_q    <= access_guard_cfg_inv;
    past_mfg_q        <= access_xmask_mfg;
    past_tp_q         <= access_unit_tp;
    past_wdog_short_q <= wdog_short;
    past_tp_write_q   <= tp_write;
    past_tp_wdata_q   <= served_wdata[TP_GROUPS-1:0];
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // One owner_now at a time, handed over only through unowned
      assert (owner_now inside {OWNER_NONE, OWNER_APB, OWNER_TAP});
      assert (!claims || served_error || owner_now == served_side || owner_now == OWNER_NONE);
      assert (!claims || served_error || !locked);
      if (past_valid_q) begin
        assert (owner_now == past_owner_q || past_owner_q == OWNER_NONE || owner_now == OWNER_NONE);
        assert (!(past_claims_q && !past_error_q) || owner_now == past_side_q);

        // Configuration held through a run
        assert (!past_locked_q || (access_unit_cfg == past_cfg_q
                && access_guard_cfg_inv == past_cfg_inv_q && access_xmask_mfg == past_mfg_q
                && access_unit_tp == past_tp_q));

        // A refused request changes nothing
        assert (!(past_served_q && past_error_q) || (access_unit_cfg == past_cfg_q
                && access_guard_cfg_inv == past_cfg_inv_q && access_xmask_mfg == past_mfg_q
                && access_unit_tp == past_tp_q && owner_now == past_owner_q
                && access_unit_cmd == '0));

        // An accepted TP_ENABLE write shows on access_unit_tp
        assert (!(past_tp_write_q && !past_error_q) || access_unit_tp == past_tp_wdata_q);
      end
      assert (!(served && served_error) || !access_diag_pop.pop);
      assert (!wdog_short || served_error);
      assert (access_unit_cfg.wdog_qch >= WDOG_QCH_MIN && access_unit_cfg.wdog_otp >= WDOG_OTP_MIN
              && access_unit_cfg.wdog_reset >= WDOG_RESET_MIN
              && access_unit_cfg.wdog_progress >= WDOG_PROGRESS_MIN);
    end
  end

endmodule
