// APB and TAP register views
//
// The APB slave has no wait states. It serves a transfer in its setup phase,
// or in an access phase that reset held back, and presents the registered
// answer in the access phase. The TAP runs on tck, and its REG_ACCESS requests
// cross to clk through the four-phase handshake into the register file's
// second requester port.
module uvl_access
  import uvl_pkg::*;
  import uvl_tap_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tck,
    input logic trst_n,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // TAP
    input  logic tap_tms,
    input  logic tap_tdi,
    output logic tap_tdo,
    output logic tap_tdo_en,

    // Read views
    input status_t        seq_access_status,
    input log_t           guard_access_log,
    input store_guard_t   store_access_status,
    input diag_access_t   diag_access_status,
    input stream_status_t store_access_stream,

    // Configuration and commands
    output cfg_t                          access_unit_cfg,
    output cfg_len_t                      access_guard_cfg_inv,
    output cmd_t                          access_unit_cmd,
    output logic          [TP_GROUPS-1:0] access_unit_tp,
    output access_xmask_t                 access_xmask_mfg,
    output access_diag_t                  access_diag_pop
);

  localparam logic [3:0] StrobeAll = 4'b1111;
  localparam int unsigned ProtPrivilegedBit = 0;
  localparam int unsigned TapReqW = $bits(tap_access_req_t);
  localparam int unsigned TapRspW = $bits(tap_access_rsp_t);

  // APB transfer
  logic                  apb_serve;
  logic                  apb_write_allowed;
  logic                  apb_regs_valid;
  logic                  apb_regs_error;
  logic [APB_DATA_W-1:0] apb_regs_rdata;
  logic                  apb_pready_q;
  logic                  apb_pslverr_q;
  logic [APB_DATA_W-1:0] apb_prdata_q;

  // A transfer whose access phase met reset is served in the first cycle after it
  assign apb_serve         = apb_psel && (!apb_penable || !apb_pready_q);
  assign apb_write_allowed = (apb_pstrb == StrobeAll) && apb_pprot[ProtPrivilegedBit];
  assign apb_regs_valid    = apb_serve && (!apb_pwrite || apb_write_allowed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pready_q  <= 1'b0;
      apb_pslverr_q <= 1'b0;
      apb_prdata_q  <= '0;
    end else begin
      apb_pready_q  <= apb_serve;
      apb_pslverr_q <= apb_serve && (apb_regs_error || !apb_regs_valid);
      if (apb_serve) begin
        apb_prdata_q <= (apb_pwrite || apb_regs_error) ? '0 : apb_regs_rdata;
      end
    end
  end

  assign apb_pready  = apb_pready_q;
  assign apb_pslverr = apb_pslverr_q;
  assign apb_prdata  = apb_prdata_q;

  // TAP and its crossing to clk
  logic            tap_handshake_req_valid;
  tap_access_req_t tap_handshake_req;
  logic            handshake_tap_busy;
  tap_access_rsp_t handshake_tap_rsp;
  logic            handshake_regs_req_valid;
  tap_access_req_t handshake_regs_req;
  logic            regs_handshake_rsp_valid;
  tap_access_rsp_t regs_handshake_rsp;

  // The handshake's own response pulse is not needed, because the TDR
  // captures the held response and the busy level.
  /* verilator lint_off PINCONNECTEMPTY */
  uvl_tap u_tap (
      .tck                    (tck),
      .trst_n                 (trst_n),
      .tap_tms                (tap_tms),
      .tap_tdi                (tap_tdi),
      .tap_tdo                (tap_tdo),
      .tap_tdo_en             (tap_tdo_en),
      .tap_handshake_req_valid(tap_handshake_req_valid),
      .tap_handshake_req      (tap_handshake_req),
      .handshake_tap_busy     (handshake_tap_busy),
      .handshake_tap_rsp      (handshake_tap_rsp)
  );

  uvl_handshake #(
      .REQ_WIDTH(TapReqW),
      .RSP_WIDTH(TapRspW),
      .RSP_STALE(TAP_ACCESS_RSP_DROPPED)
  ) u_tap_handshake (
      .tck          (tck),
      .trst_n       (trst_n),
      .tck_req_valid(tap_handshake_req_valid),
      .tck_req_data (tap_handshake_req),
      .tck_busy     (handshake_tap_busy),
      .tck_rsp_valid(),
      .tck_rsp_data (handshake_tap_rsp),
      .clk          (clk),
      .rst_n        (rst_n),
      .clk_req_valid(handshake_regs_req_valid),
      .clk_req_data (handshake_regs_req),
      .clk_rsp_valid(regs_handshake_rsp_valid),
      .clk_rsp_data (regs_handshake_rsp)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Register file
  uvl_access_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_req_valid       (apb_regs_valid),
      .apb_req_write       (apb_pwrite),
      .apb_req_addr        (apb_paddr),
      .apb_req_wdata       (apb_pwdata),
      .apb_rsp_error       (apb_regs_error),
      .apb_rsp_rdata       (apb_regs_rdata),
      .tap_req_valid       (handshake_regs_req_valid),
      .tap_req_write       (handshake_regs_req.write),
      .tap_req_addr        (handshake_regs_req.addr),
      .tap_req_wdata       (handshake_regs_req.wdata),
      .tap_rsp_valid       (regs_handshake_rsp_valid),
      .tap_rsp_error       (regs_handshake_rsp.error),
      .tap_rsp_rdata       (regs_handshake_rsp.rdata),
      .seq_access_status   (seq_access_status),
      .guard_access_log    (guard_access_log),
      .store_access_status (store_access_status),
      .diag_access_status  (diag_access_status),
      .store_access_stream (store_access_stream),
      .access_unit_cfg     (access_unit_cfg),
      .access_guard_cfg_inv(access_guard_cfg_inv),
      .access_unit_cmd     (access_unit_cmd),
      .access_unit_tp      (access_unit_tp),
      .access_xmask_mfg    (access_xmask_mfg),
      .access_diag_pop     (access_diag_pop)
  );

endmodule
