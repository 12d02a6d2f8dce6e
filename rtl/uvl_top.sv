// Uvarovite-LBIST top level: at-speed logic BIST and scan compression for one partition
module uvl_top
  import uvl_pkg::*;
#(
    parameter int unsigned NUM_QPORTS          = NUM_QPORTS_DEFAULT,
    parameter int unsigned SCAN_EN_PART_STAGES = 1
) (
    // Clocks and resets
    input logic clk,
    input logic clk_b,
    input logic tck,
    input logic rst_n,
    input logic rst_b_n,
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

    // Tester channels
    input  logic [NUM_CHANNELS-1:0] tester_si,
    output logic [NUM_CHANNELS-1:0] tester_so,

    // Partition chains and clocks
    output logic [NUM_CHAINS-1:0] chain_si,
    input  logic [NUM_CHAINS-1:0] chain_so,
    output logic                  scan_en,
    output logic                  part_clk_a,
    output logic                  part_clk_b,

    // Test-point enables of the partition
    output logic [TP_GROUPS-1:0] tp_en,
    output logic                 tp_mode,

    // Q-channel and clamp
    output logic [NUM_QPORTS-1:0] q_reqn,
    input  logic [NUM_QPORTS-1:0] q_acceptn,
    input  logic [NUM_QPORTS-1:0] q_deny,
    input  logic [NUM_QPORTS-1:0] q_active,
    output logic                  clamp_en,

    // Reset handoff and droop
    output logic rh_req,
    input  logic rh_ack,
    input  logic droop_warn,

    // OTP read port
    output logic                   otp_req,
    output logic [ OTP_ADDR_W-1:0] otp_addr,
    input  logic                   otp_rvalid,
    input  logic [ OTP_DATA_W-1:0] otp_rdata,
    input  logic [OTP_CHECK_W-1:0] otp_rcheck,
    input  logic                   otp_rerror,

    // Dual-rail error to the safety manager
    output logic safe_err_p,
    output logic safe_err_n
);

  // Controller reset
  logic                            rst_sync_n;

  // Configuration and commands
  cfg_t                            access_unit_cfg;
  cfg_len_t                        access_guard_cfg_inv;
  cmd_t                            access_unit_cmd;
  logic           [ TP_GROUPS-1:0] access_unit_tp;
  access_xmask_t                   access_xmask_mfg;
  access_diag_t                    access_diag_pop;
  diag_access_t                    diag_access_status;

  // Sequencer bundles
  seq_store_t                      seq_store_ctrl;
  seq_prpg_t                       seq_prpg_ctrl;
  seq_decomp_t                     seq_decomp_ctrl;
  seq_tester_t                     seq_compact_tester;
  seq_unload_t                     seq_unload_tag;
  seq_xmask_t                      seq_xmask_base;
  seq_occ_t                        seq_occ_ctrl;
  seq_isol_t                       seq_isol_ctrl;
  seq_guard_t                      seq_guard_events;
  status_t                         seq_access_status;
  seq_state_e                      seq_guard_state;

  // Datapath bundles
  decomp_prpg_t                    decomp_prpg_inject;
  decomp_store_t                   decomp_store_pop;
  decomp_seq_t                     decomp_seq_ready;
  decomp_guard_t                   decomp_guard_stream;
  prpg_guard_t                     prpg_guard_parity;
  logic           [NUM_CHAINS-1:0] xmask_compact_mask;
  compact_misr_t                   compact_misr_data;
  compact_diag_t                   compact_diag_parity;
  misr_guard_t                     misr_guard_sig;

  // Store bundles
  store_seq_t                      store_seq_record;
  record_head_t                    store_guard_record;
  logic           [    RING_W-1:0] store_prpg_seed;
  logic           [NUM_CHAINS-1:0] store_xmask_base;
  store_guard_t                    store_guard_status;
  store_state_e                    store_guard_state;
  store_xmask_t                    store_xmask_stage;
  store_diag_t                     store_diag_word;
  store_stream_t                   store_decomp_stream;
  stream_status_t                  store_access_stream;

  // Run control bundles
  occ_seq_t                        occ_seq_status;
  occ_isol_t                       occ_isol_status;
  occ_guard_t                      occ_guard_events;
  occ_state_e                      occ_guard_state;
  isol_seq_t                       isol_seq_status;
  isol_occ_t                       isol_occ_ctrl;
  isol_guard_t                     isol_guard_status;
  isol_state_e                     isol_guard_state;

  // Guard bundles
  guard_seq_t                      guard_seq_ctrl;
  guard_diag_t                     guard_diag_ctrl;
  guard_isol_t                     guard_isol_force;
  log_t                            guard_access_log;


  uvl_reset_sync u_rst_sync (
      .clk        (clk),
      .async_rst_n(rst_n),
      .sync_rst_n (rst_sync_n)
  );

  uvl_access u_access (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .tck                 (tck),
      .trst_n              (trst_n),
      .apb_paddr           (apb_paddr),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .tap_tms             (tap_tms),
      .tap_tdi             (tap_tdi),
      .tap_tdo             (tap_tdo),
      .tap_tdo_en          (tap_tdo_en),
      .seq_access_status   (seq_access_status),
      .guard_access_log    (guard_access_log),
      .store_access_status (store_guard_status),
      .diag_access_status  (diag_access_status),
      .store_access_stream (store_access_stream),
      .access_unit_cfg     (access_unit_cfg),
      .access_guard_cfg_inv(access_guard_cfg_inv),
      .access_unit_cmd     (access_unit_cmd),
      .access_unit_tp      (access_unit_tp),
      .access_xmask_mfg    (access_xmask_mfg),
      .access_diag_pop     (access_diag_pop)
  );

  uvl_seq #(
      .SCAN_EN_PART_STAGES(SCAN_EN_PART_STAGES)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .access_unit_cfg   (access_unit_cfg),
      .access_unit_cmd   (access_unit_cmd),
      .access_unit_tp    (access_unit_tp),
      .store_seq_record  (store_seq_record),
      .decomp_seq_ready  (decomp_seq_ready),
      .occ_seq_status    (occ_seq_status),
      .isol_seq_status   (isol_seq_status),
      .guard_seq_ctrl    (guard_seq_ctrl),
      .guard_isol_force  (guard_isol_force),
      .seq_store_ctrl    (seq_store_ctrl),
      .seq_prpg_ctrl     (seq_prpg_ctrl),
      .seq_decomp_ctrl   (seq_decomp_ctrl),
      .seq_compact_tester(seq_compact_tester),
      .seq_unload_tag    (seq_unload_tag),
      .seq_xmask_base    (seq_xmask_base),
      .seq_occ_ctrl      (seq_occ_ctrl),
      .seq_isol_ctrl     (seq_isol_ctrl),
      .seq_guard_events  (seq_guard_events),
      .seq_guard_state   (seq_guard_state),
      .seq_access_status (seq_access_status),
      .tp_en             (tp_en)
  );

  uvl_decomp u_decomp (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .tester_si          (tester_si),
      .seq_decomp_ctrl    (seq_decomp_ctrl),
      .store_decomp_stream(store_decomp_stream),
      .decomp_store_pop   (decomp_store_pop),
      .decomp_seq_ready   (decomp_seq_ready),
      .decomp_guard_stream(decomp_guard_stream),
      .decomp_prpg_inject (decomp_prpg_inject)
  );

  uvl_prpg u_prpg (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .seq_prpg_ctrl     (seq_prpg_ctrl),
      .store_prpg_seed   (store_prpg_seed),
      .decomp_prpg_inject(decomp_prpg_inject),
      .chain_si          (chain_si),
      .prpg_guard_parity (prpg_guard_parity)
  );

  uvl_xmask u_xmask (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .access_xmask_len  (access_unit_cfg.len),
      .access_xmask_mfg  (access_xmask_mfg),
      .seq_xmask_base    (seq_xmask_base),
      .store_xmask_base  (store_xmask_base),
      .seq_unload_tag    (seq_unload_tag),
      .store_xmask_stage (store_xmask_stage),
      .xmask_compact_mask(xmask_compact_mask)
  );

  uvl_compact u_compact (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .chain_so           (chain_so),
      .seq_unload_tag     (seq_unload_tag),
      .xmask_compact_mask (xmask_compact_mask),
      .access_compact_mode(access_unit_cfg.len.mode),
      .seq_tester_frame   (seq_compact_tester),
      .compact_misr_data  (compact_misr_data),
      .compact_diag_parity(compact_diag_parity),
      .tester_so          (tester_so)
  );

  uvl_misr u_misr (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .access_misr_mode (access_unit_cfg.len.mode),
      .compact_misr_data(compact_misr_data),
      .misr_guard_sig   (misr_guard_sig)
  );

  uvl_store u_store (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .seq_store_ctrl     (seq_store_ctrl),
      .access_store_len   (access_unit_cfg.len),
      .seq_unload_tag     (seq_unload_tag),
      .decomp_store_pop   (decomp_store_pop),
      .otp_req            (otp_req),
      .otp_addr           (otp_addr),
      .otp_rvalid         (otp_rvalid),
      .otp_rdata          (otp_rdata),
      .otp_rcheck         (otp_rcheck),
      .otp_rerror         (otp_rerror),
      .store_seq_record   (store_seq_record),
      .store_guard_record (store_guard_record),
      .store_prpg_seed    (store_prpg_seed),
      .store_xmask_base   (store_xmask_base),
      .store_guard_status (store_guard_status),
      .store_guard_state  (store_guard_state),
      .store_xmask_stage  (store_xmask_stage),
      .store_diag_word    (store_diag_word),
      .store_decomp_stream(store_decomp_stream),
      .store_access_stream(store_access_stream)
  );

  uvl_occ u_occ (
      .clk             (clk),
      .clk_b           (clk_b),
      .rst_n           (rst_sync_n),
      .rst_b_n         (rst_b_n),
      .seq_occ_ctrl    (seq_occ_ctrl),
      .isol_occ_ctrl   (isol_occ_ctrl),
      .guard_isol_force(guard_isol_force),
      .part_clk_a      (part_clk_a),
      .part_clk_b      (part_clk_b),
      .tp_mode         (tp_mode),
      .occ_seq_status  (occ_seq_status),
      .occ_isol_status (occ_isol_status),
      .occ_guard_events(occ_guard_events),
      .occ_guard_state (occ_guard_state)
  );

  uvl_isol #(
      .NUM_QPORTS(NUM_QPORTS)
  ) u_isol (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .access_unit_cfg  (access_unit_cfg),
      .seq_isol_ctrl    (seq_isol_ctrl),
      .occ_isol_status  (occ_isol_status),
      .guard_isol_force (guard_isol_force),
      .q_acceptn        (q_acceptn),
      .q_deny           (q_deny),
      .q_active         (q_active),
      .rh_ack           (rh_ack),
      .droop_warn       (droop_warn),
      .q_reqn           (q_reqn),
      .clamp_en         (clamp_en),
      .scan_en          (scan_en),
      .rh_req           (rh_req),
      .isol_seq_status  (isol_seq_status),
      .isol_occ_ctrl    (isol_occ_ctrl),
      .isol_guard_status(isol_guard_status),
      .isol_guard_state (isol_guard_state)
  );

  uvl_guard u_guard (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .access_unit_cfg     (access_unit_cfg),
      .access_guard_cfg_inv(access_guard_cfg_inv),
      .access_unit_cmd     (access_unit_cmd),
      .access_unit_tp      (access_unit_tp),
      .seq_guard_events    (seq_guard_events),
      .seq_guard_state     (seq_guard_state),
      .seq_access_status   (seq_access_status),
      .seq_unload_tag      (seq_unload_tag),
      .seq_prpg_ctrl       (seq_prpg_ctrl),
      .store_guard_record  (store_guard_record),
      .store_guard_status  (store_guard_status),
      .store_guard_state   (store_guard_state),
      .prpg_guard_parity   (prpg_guard_parity),
      .decomp_prpg_inject  (decomp_prpg_inject),
      .decomp_guard_stream (decomp_guard_stream),
      .misr_guard_sig      (misr_guard_sig),
      .occ_guard_events    (occ_guard_events),
      .occ_guard_state     (occ_guard_state),
      .isol_guard_status   (isol_guard_status),
      .isol_guard_state    (isol_guard_state),
      .tp_en               (tp_en),
      .tp_mode             (tp_mode),
      .guard_seq_ctrl      (guard_seq_ctrl),
      .guard_diag_ctrl     (guard_diag_ctrl),
      .guard_isol_force    (guard_isol_force),
      .guard_access_log    (guard_access_log),
      .safe_err_p          (safe_err_p),
      .safe_err_n          (safe_err_n)
  );

  uvl_diag u_diag (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .access_unit_cmd    (access_unit_cmd),
      .misr_guard_sig     (misr_guard_sig),
      .compact_diag_parity(compact_diag_parity),
      .access_diag_pop    (access_diag_pop),
      .guard_diag_ctrl    (guard_diag_ctrl),
      .store_diag_word    (store_diag_word),
      .diag_access_status (diag_access_status)
  );

endmodule
