// APB and TAP register views
//
// The APB slave has no wait states. It serves a transfer in its setup phase,
// or in an access phase that reset held back, and presents the registered
// answer in the access phase. The register file has a second requester port
// for the TAP, which is tied off in this build.
module uvl_access
  import uvl_pkg::*;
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
    input status_t      seq_access_status,
    input log_t         guard_access_log,
    input store_guard_t store_access_status,

    // Configuration and commands
    output cfg_t     access_unit_cfg,
    output cfg_len_t access_guard_cfg_inv,
    output cmd_t     access_unit_cmd
);

  localparam logic [3:0] StrobeAll = 4'b1111;
  localparam int unsigned ProtPrivilegedBit = 0;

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

  // TAP requester, not built in this release
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  tap_regs_error;
  logic [APB_DATA_W-1:0] tap_regs_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tap_tdo    = 1'b0;
  assign tap_tdo_en = 1'b0;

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
      .tap_req_valid       (1'b0),
      .tap_req_write       (1'b0),
      .tap_req_addr        ('0),
      .tap_req_wdata       ('0),
      .tap_rsp_error       (tap_regs_error),
      .tap_rsp_rdata       (tap_regs_rdata),
      .seq_access_status   (seq_access_status),
      .guard_access_log    (guard_access_log),
      .store_access_status (store_access_status),
      .access_unit_cfg     (access_unit_cfg),
      .access_guard_cfg_inv(access_guard_cfg_inv),
      .access_unit_cmd     (access_unit_cmd)
  );

endmodule
