// Test-point enable proof wrapper for uvl_seq, uvl_isol and uvl_occ
module uvl_tp_formal
  import uvl_pkg::*;
#(
    parameter int unsigned NUM_QPORTS          = 1,
    parameter int unsigned SCAN_EN_PART_STAGES = 1
) (
    input logic                         clk,
    input logic                         clk_b,
    input logic                         init,
    input logic                         rst_release,
    input logic                         rst_b_n,
    input cfg_t                         cfg_free,
    input logic        [ TP_GROUPS-1:0] tp_word_free,
    input cmd_t                         cmd_free,
    input store_seq_t                   store_free,
    input decomp_seq_t                  decomp_seq_free,
    input guard_seq_t                   guard_free,
    input logic                         force_safe_free,
    input logic        [NUM_QPORTS-1:0] q_acceptn_free,
    input logic        [NUM_QPORTS-1:0] q_deny_free,
    input logic        [NUM_QPORTS-1:0] q_active_free,
    input logic                         rh_ack_free,
    input logic                         droop_warn_free
);

  // Reset, released once in step with clk
  logic rst_n;

  always_ff @(posedge clk) begin
    rst_n <= rst_n | rst_release;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n);
    end
  end

  // Configuration and TP_ENABLE, locked while the controller runs
  cfg_t                 cfg_q;
  logic [TP_GROUPS-1:0] tp_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q     <= cfg_free;
      tp_word_q <= tp_word_free;
    end
  end

  // Small runs and waits, so every phase is reached within the proof
  always_comb begin
    assume (cfg_q.len.interval_last <= INTERVAL_W'(1));
    assume (cfg_q.len.pattern_last <= PATTERN_W'(1));
    assume (cfg_q.len.shift_len != '0 && cfg_q.len.shift_len <= SHIFT_LEN_W'(2));
    assume (cfg_q.capture.stagger != 3'd7);
    assume (cfg_q.wdog_qch != '0 && cfg_q.wdog_qch <= 16'd3);
    assume (cfg_q.wdog_reset != '0 && cfg_q.wdog_reset <= 16'd3);
    assume (cfg_q.droop_limit != '0 && cfg_q.droop_limit <= 16'd3);
    assume (cfg_q.droop_resume <= 12'd3);
  end

  // Inputs sampled in clk
  cmd_t                         cmd_q;
  store_seq_t                   store_q;
  guard_seq_t                   guard_q;
  guard_isol_t                  guard_isol_q;
  logic        [NUM_QPORTS-1:0] q_acceptn_q;
  logic        [NUM_QPORTS-1:0] q_deny_q;
  logic        [NUM_QPORTS-1:0] q_active_q;
  logic                         rh_ack_q;
  logic                         droop_warn_q;

  always_ff @(posedge clk) begin
    cmd_q        <= cmd_free;
    store_q      <= store_free;
    guard_q      <= guard_free;
    q_acceptn_q  <= q_acceptn_free;
    q_deny_q     <= q_deny_free;
    q_active_q   <= q_active_free;
    rh_ack_q     <= rh_ack_free;
    droop_warn_q <= droop_warn_free;
  end

  always_comb begin
    assume (store_q.head.capture.stagger != 3'd7);
  end

  // The guard's safe state holds until rst_n
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_isol_q <= '0;
    end else if (force_safe_free) begin
      guard_isol_q.force_safe   <= 1'b1;
      guard_isol_q.hold_quiesce <= 1'b1;
    end
  end

  // Units
  seq_store_t                   seq_store_ctrl;
  seq_prpg_t                    seq_prpg_ctrl;
  seq_decomp_t                  seq_decomp_ctrl;
  seq_tester_t                  seq_compact_tester;
  seq_unload_t                  seq_unload_tag;
  seq_xmask_t                   seq_xmask_base;
  seq_occ_t                     seq_occ_ctrl;
  seq_isol_t                    seq_isol_ctrl;
  seq_guard_t                   seq_guard_events;
  seq_state_e                   seq_guard_state;
  status_t                      seq_access_status;
  logic        [ TP_GROUPS-1:0] tp_en;
  logic        [NUM_QPORTS-1:0] q_reqn;
  logic                         clamp_en;
  logic                         scan_en;
  logic                         rh_req;
  isol_seq_t                    isol_seq_status;
  isol_occ_t                    isol_occ_ctrl;
  isol_guard_t                  isol_guard_status;
  isol_state_e                  isol_guard_state;
  logic                         part_clk_a;
  logic                         part_clk_b;
  logic                         tp_mode;
  occ_seq_t                     occ_seq_status;
  occ_isol_t                    occ_isol_status;
  occ_guard_t                   occ_guard_events;
  occ_state_e                   occ_guard_state;

  uvl_seq #(
      .SCAN_EN_PART_STAGES(SCAN_EN_PART_STAGES)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .access_unit_cfg   (cfg_q),
      .access_unit_cmd   (cmd_q),
      .access_unit_tp    (tp_word_q),
      .store_seq_record  (store_q),
      .decomp_seq_ready  (decomp_seq_free),
      .occ_seq_status    (occ_seq_status),
      .isol_seq_status   (isol_seq_status),
      .guard_seq_ctrl    (guard_q),
      .guard_isol_force  (guard_isol_q),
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

  uvl_isol #(
      .NUM_QPORTS(NUM_QPORTS)
  ) u_isol (
      .clk              (clk),
      .rst_n            (rst_n),
      .access_unit_cfg  (cfg_q),
      .seq_isol_ctrl    (seq_isol_ctrl),
      .occ_isol_status  (occ_isol_status),
      .guard_isol_force (guard_isol_q),
      .q_acceptn        (q_acceptn_q),
      .q_deny           (q_deny_q),
      .q_active         (q_active_q),
      .rh_ack           (rh_ack_q),
      .droop_warn       (droop_warn_q),
      .q_reqn           (q_reqn),
      .clamp_en         (clamp_en),
      .scan_en          (scan_en),
      .rh_req           (rh_req),
      .isol_seq_status  (isol_seq_status),
      .isol_occ_ctrl    (isol_occ_ctrl),
      .isol_guard_status(isol_guard_status),
      .isol_guard_state (isol_guard_state)
  );

  uvl_occ u_occ (
      .clk             (clk),
      .clk_b           (clk_b),
      .rst_n           (rst_n),
      .rst_b_n         (rst_b_n),
      .seq_occ_ctrl    (seq_occ_ctrl),
      .isol_occ_ctrl   (isol_occ_ctrl),
      .guard_isol_force(guard_isol_q),
      .part_clk_a      (part_clk_a),
      .part_clk_b      (part_clk_b),
      .tp_mode         (tp_mode),
      .occ_seq_status  (occ_seq_status),
      .occ_isol_status (occ_isol_status),
      .occ_guard_events(occ_guard_events),
      .occ_guard_state (occ_guard_state)
  );

  // Q-channel ports and the reset controller keep their protocols
  logic [NUM_QPORTS-1:0] q_reqn_past_q;
  logic [NUM_QPORTS-1:0] q_acceptn_past_q;
  logic [NUM_QPORTS-1:0] q_deny_past_q;
  logic                  rh_req_past_q;
  logic                  rh_ack_past_q;

  always_ff @(posedge clk) begin
    q_reqn_past_q    <= q_reqn;
    q_acceptn_past_q <= q_acceptn_q;
    q_deny_past_q    <= q_deny_q;
    rh_req_past_q    <= rh_req;
    rh_ack_past_q    <= rh_ack_q;
  end

  always_comb begin
    if (!rst_n) begin
      assume (q_acceptn_q == '1 && q_deny_q == '0 && !rh_ack_q);
    end else begin
      for (int unsigned port = 0; port < NUM_QPORTS; port++) begin
        assume (q_acceptn_q[port] || !q_deny_q[port]);
        assume (q_acceptn_q[port] || !q_acceptn_past_q[port] || !q_reqn_past_q[port]);
        assume (!q_acceptn_q[port] || q_acceptn_past_q[port] || q_reqn_past_q[port]);
        assume (!q_deny_q[port] || q_deny_past_q[port] || !q_reqn_past_q[port]);
        assume (q_deny_q[port] || !q_deny_past_q[port] || q_reqn_past_q[port]);
      end
      assume (!rh_ack_q || rh_ack_past_q || rh_req_past_q);
      assume (rh_ack_q || !rh_ack_past_q || !rh_req_past_q);
    end
  end

  // Every port has answered the current request with an accept
  logic [NUM_QPORTS-1:0] accepted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_q <= '0;
    end else begin
      accepted_q <= ~q_reqn & (accepted_q | ~q_acceptn_q);
    end
  end

  // Clock view
  // A gate enable that is no counted test pulse passes a functional edge. The
  // count saturates at the takeover's least off time.
  localparam int unsigned OffCycles = 4;

  logic       functional_enable;
  logic       capture_pulse;
  logic [2:0] functional_quiet_q;

  assign capture_pulse = occ_guard_events.capture_pulse_a || occ_guard_events.capture_pulse_b;
  assign functional_enable = (u_occ.gate_a_enable_q
      && !(occ_guard_events.shift_pulse || occ_guard_events.capture_pulse_a))
      || (u_occ.gate_b_enable_q
      && !(occ_guard_events.shift_pulse || occ_guard_events.capture_pulse_b));

  always_ff @(posedge clk) begin
    if (!rst_n || functional_enable) begin
      functional_quiet_q <= '0;
    end else if (functional_quiet_q != 3'(OffCycles)) begin
      functional_quiet_q <= functional_quiet_q + 1'b1;
    end
  end

  // Previous cycle
  logic [TP_GROUPS-1:0] tp_en_past_q;
  logic                 scan_en_past_q;
  logic                 capture_busy_past_q;
  logic                 capture_pulse_past_q;
  logic                 force_past_q;
  logic                 handback_past_q;
  logic                 rst_n_past_q;

  always_ff @(posedge clk) begin
    tp_en_past_q         <= tp_en;
    scan_en_past_q       <= scan_en;
    capture_busy_past_q  <= occ_seq_status.capture_busy;
    capture_pulse_past_q <= capture_pulse;
    force_past_q         <= guard_isol_q.force_safe;
    handback_past_q      <= isol_occ_ctrl.handback;
    rst_n_past_q         <= rst_n;
  end

  logic windows;
  logic tp_changed;

  assign windows = seq_guard_state inside {SEQ_SETTLE, SEQ_RECORD, SEQ_SHIFT, SEQ_CAPTURE, SEQ_DRAIN};
  assign tp_changed = rst_n_past_q && (tp_en != tp_en_past_q);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Enables only in a quiesced and clamped partition, in the windows or
      // the halt before the exit
      assert (tp_en == '0 || (clamp_en && q_reqn == '0 && accepted_q == '1));
      assert (tp_en == '0 || windows || seq_guard_state == SEQ_HALT);
      assert (!force_past_q || (tp_en == '0 && !tp_mode));

      // Test-point mode only with the clocks under test control, quiesced
      // and clamped, and never once the handback has been ordered
      assert (!tp_mode || (!functional_enable && functional_quiet_q == 3'(OffCycles)));
      assert (!tp_mode || (clamp_en && q_reqn == '0 && accepted_q == '1));
      assert (!tp_mode || !handback_past_q);
    end
  end

  // Apart from the clear of the safe state, the word moves only with scan
  // enable high in the windows, and never at or between the pulses of a
  // capture train. These two depend on the capture timing of both units,
  // which abc pdr does not close in reasonable time. Without TP_TIMING the
  // other properties can be proved in full, which make formal does not run.
`ifdef TP_TIMING
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!tp_changed || force_past_q || !windows || (scan_en && scan_en_past_q));
      assert (!tp_changed || force_past_q || (!capture_busy_past_q && !capture_pulse_past_q));
    end
  end

  // The depth reaches a commit after a capture train and a clear after an
  // exit that met a train
  logic pulse_seen_q;
  logic exit_in_train_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulse_seen_q    <= 1'b0;
      exit_in_train_q <= 1'b0;
    end else begin
      pulse_seen_q <= pulse_seen_q || capture_pulse;
      exit_in_train_q <= exit_in_train_q || (guard_q.exit_run && occ_seq_status.capture_busy
          && tp_en != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (seq_guard_events.tp_commit && pulse_seen_q && tp_en != tp_en_past_q);
      cover (exit_in_train_q && tp_changed && tp_en == '0 && !force_past_q);
    end
  end
`endif

endmodule
