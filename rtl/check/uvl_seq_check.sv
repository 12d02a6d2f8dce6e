// Sequencer checks
module uvl_seq_check
  import uvl_pkg::*;
#(
    parameter int unsigned SCAN_EN_PART_STAGES = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    // Only a few fields of each bundle are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                        access_unit_cfg,
    input logic        [TP_GROUPS-1:0] access_unit_tp,
    input store_seq_t                  store_seq_record,
    input decomp_seq_t                 decomp_seq_ready,
    input guard_isol_t                 guard_isol_force,
    input occ_seq_t                    occ_seq_status,
    input isol_seq_t                   isol_seq_status,
    input seq_store_t                  seq_store_ctrl,
    input seq_prpg_t                   seq_prpg_ctrl,
    input seq_decomp_t                 seq_decomp_ctrl,
    input seq_tester_t                 seq_compact_tester,
    input seq_unload_t                 seq_unload_tag,
    input seq_xmask_t                  seq_xmask_base,
    input seq_occ_t                    seq_occ_ctrl,
    input seq_isol_t                   seq_isol_ctrl,
    input seq_guard_t                  seq_guard_events,
    input seq_state_e                  seq_guard_state,
    input status_t                     seq_access_status,
    input logic                        decide_go,
    input logic                        stream_needed,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [TP_GROUPS-1:0] tp_en
);

  localparam int unsigned K = SCAN_EN_STAGES_BLOCK + SCAN_EN_PART_STAGES;

  logic scan_en;
  logic mode_mfg;
  assign scan_en  = seq_isol_ctrl.scan_en;
  assign mode_mfg = access_unit_cfg.len.mode == MODE_MFG;

  // Encoding
  a_state_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(seq_guard_state));

  a_broken_state_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) !$onehot(
      seq_guard_state
  ) |=> seq_guard_state inside {SEQ_IDLE, SEQ_EXIT, SEQ_CANCEL});

  // Strobes
  a_ring_strobes_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {seq_prpg_ctrl.clear, seq_prpg_ctrl.reseed, seq_prpg_ctrl.step}
  ));

  a_sample_with_shift :
  assert property (@(posedge clk) disable iff (!rst_n) seq_unload_tag.sample == seq_occ_ctrl.shift);

  a_shift_before_b_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_occ_ctrl.shift |-> !occ_seq_status.b_edge);

  a_reseed_with_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_prpg_ctrl.reseed |-> store_seq_record.head_valid && seq_guard_events.load_commit);

  logic [3:0] store_strobes;
  assign store_strobes = {
    seq_store_ctrl.start, seq_store_ctrl.restart, seq_store_ctrl.stop, seq_store_ctrl.release_stage
  };

  a_store_strobes_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (store_strobes & $past(
      store_strobes
  )) == '0);

  a_release_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) seq_store_ctrl.release_stage |-> $past(
      seq_xmask_base.commit
  ));

  // Scan enable around the pulses
  // The partition flops see the intent K edges late, so the intent must have
  // been steady for K cycles when a shift strobe is issued.
  logic [K-2:0] scan_en_history_q;

  if (K == 2) begin : g_history_one
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scan_en_history_q <= '0;
      end else begin
        scan_en_history_q <= scan_en;
      end
    end
  end else begin : g_history_many
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scan_en_history_q <= '0;
      end else begin
        scan_en_history_q <= {scan_en_history_q[K-3:0], scan_en};
      end
    end
  end

  a_shift_scan_en_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_occ_ctrl.shift |-> scan_en && (&scan_en_history_q[K-2:0]));

  a_capture_scan_en_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_occ_ctrl.capture |-> !scan_en && ((K < 3) || !scan_en_history_q[0]));

  // The intent stays low until the last pulse of the train has been seen
  logic [4:0] low_left_q;
  logic [4:0] train_last;

  always_comb begin
    logic [4:0] first_pulse;
    logic [4:0] last_a;
    logic [4:0] start_b;
    logic [4:0] last_b;
    first_pulse = 5'(K + 1);
    start_b     = '0;
    if (seq_occ_ctrl.capture_cfg.b_first) begin
      first_pulse = first_pulse + {4'd0, first_pulse[0]};
      last_b = first_pulse + {2'd0, seq_occ_ctrl.capture_cfg.pulses_b_m1, 1'b0};
      last_a = first_pulse + {2'd0, seq_occ_ctrl.capture_cfg.stagger}
          + {3'd0, seq_occ_ctrl.capture_cfg.pulses_a_m1};
    end else begin
      last_a  = first_pulse + {3'd0, seq_occ_ctrl.capture_cfg.pulses_a_m1};
      start_b = first_pulse + {2'd0, seq_occ_ctrl.capture_cfg.stagger};
      start_b = start_b + {4'd0, start_b[0]};
      last_b  = start_b + {2'd0, seq_occ_ctrl.capture_cfg.pulses_b_m1, 1'b0};
    end
    train_last = (last_a > last_b) ? last_a : last_b;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_left_q <= '0;
    end else if (seq_occ_ctrl.capture) begin
      low_left_q <= train_last - 5'(K) + 5'd1;
    end else if (low_left_q != '0) begin
      low_left_q <= low_left_q - 5'd1;
    end
  end

  a_scan_en_low_in_train :
  assert property (@(posedge clk) disable iff (!rst_n) (low_left_q != '0) |-> !scan_en);

  a_no_shift_in_train :
  assert property (@(posedge clk) disable iff (!rst_n)
      (low_left_q != '0) |-> !seq_occ_ctrl.shift && !seq_occ_ctrl.capture);

  // Isolation requests
  a_exit_not_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seq_isol_ctrl.exit && seq_isol_ctrl.cancel));

  a_scan_en_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_en |-> seq_isol_ctrl.entry && seq_guard_events.run_active);

  a_entry_ends_after_isol :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      seq_isol_ctrl.entry
  ) |-> $past(
      isol_seq_status.exit_done || isol_seq_status.cancelled
  ));

  // Manufacturing mode sync and warm-up slots
  localparam int unsigned SYNC_COUNT_W = $clog2(SYNC_SLOTS + 1);
  localparam int unsigned WARMUP_COUNT_W = $clog2(WARMUP_SLOTS + 1);

  logic [  SYNC_COUNT_W-1:0] sync_seen_q;
  logic [WARMUP_COUNT_W-1:0] warmup_seen_q;
  logic                      shift_seen_q;
  logic                      warmup_step;

  assign warmup_step = seq_prpg_ctrl.step && mode_mfg && !shift_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_seen_q   <= '0;
      warmup_seen_q <= '0;
      shift_seen_q  <= 1'b0;
    end else if (seq_guard_state == SEQ_IDLE) begin
      sync_seen_q   <= '0;
      warmup_seen_q <= '0;
      shift_seen_q  <= 1'b0;
    end else begin
      if (seq_compact_tester.sync && sync_seen_q != '1) begin
        sync_seen_q <= sync_seen_q + 1'b1;
      end
      if (warmup_step && warmup_seen_q != '1) begin
        warmup_seen_q <= warmup_seen_q + 1'b1;
      end
      if (seq_occ_ctrl.shift) begin
        shift_seen_q <= 1'b1;
      end
    end
  end

  a_prelude_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_occ_ctrl.shift && !shift_seen_q && mode_mfg
      |-> sync_seen_q == SYNC_COUNT_W'(SYNC_SLOTS)
      && warmup_seen_q == WARMUP_COUNT_W'(WARMUP_SLOTS));

  a_sync_before_warmup :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_compact_tester.sync |-> mode_mfg && !shift_seen_q && !seq_occ_ctrl.shift
      && warmup_seen_q == '0 && (sync_seen_q < SYNC_COUNT_W'(SYNC_SLOTS)));

  a_warmup_after_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
      warmup_step |-> sync_seen_q == SYNC_COUNT_W'(SYNC_SLOTS));

  a_sync_odd :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_compact_tester.sync |-> seq_compact_tester.odd == sync_seen_q[0]);

  a_sync_without_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_compact_tester.sync |-> !seq_prpg_ctrl.step && !$past(
      seq_decomp_ctrl.sample
  ));

  // Injection only in warm-up and shift slots of manufacturing mode
  a_inject_mfg_only :
  assert property (@(posedge clk) disable iff (!rst_n) seq_decomp_ctrl.sample |-> mode_mfg);

  // The slot pipeline is emptied when the windows are left, so an abort may
  // drop the step of a sample
  a_inject_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) seq_decomp_ctrl.sample && !$past(
      seq_occ_ctrl.shift, 2
  ) |=> seq_prpg_ctrl.step || seq_occ_ctrl.stop || !seq_occ_ctrl.run);

  a_mfg_step_injects :
  assert property (@(posedge clk) disable iff (!rst_n) seq_prpg_ctrl.step && mode_mfg |-> $past(
      seq_decomp_ctrl.sample
  ));

  a_mfg_no_reseed :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode_mfg |-> !seq_prpg_ctrl.reseed && !seq_store_ctrl.restart);

  // Low-toggle hold
  a_hold_bist_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_prpg_ctrl.hold_groups != '0 |-> !mode_mfg && seq_prpg_ctrl.step);

  // Unload of the next window
  a_unload_next_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      seq_store_ctrl.unload_next
  ) |-> seq_guard_events.window_start || seq_guard_events.retry_start || $past(
      seq_guard_state == SEQ_IDLE
  ));

  a_window_waits_unload_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_guard_events.window_start && !mode_mfg && $past(
      seq_store_ctrl.unload_next.valid
  ) |-> $past(
      store_seq_record.unload_ready
  ));

  a_diag_tag_unloads :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_unload_tag.sample && seq_unload_tag.tag.diag |-> seq_unload_tag.tag.unload_valid);

  a_store_diag_bist_only :
  assert property (@(posedge clk) disable iff (!rst_n) seq_store_ctrl.diag |-> !mode_mfg);

  // Test-point word
  // A new word is shown only in the windows, in the cycle after a shift
  // strobe, with the scan enable port high before and after the change. The
  // port follows the intent one cycle later.
  logic                 windows;
  logic                 tp_commit;
  logic                 tp_changed;
  logic [TP_GROUPS-1:0] tp_en_past_q;
  logic [          1:0] tp_scan_en_past_q;
  logic                 tp_shift_past_q;
  logic                 tp_force_past_q;
  logic                 tp_busy_past_q;

  assign windows = seq_guard_state inside {SEQ_SETTLE, SEQ_RECORD, SEQ_SHIFT, SEQ_CAPTURE, SEQ_DRAIN};
  assign tp_commit = seq_guard_events.tp_commit;
  assign tp_changed = tp_en != tp_en_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_en_past_q      <= '0;
      tp_scan_en_past_q <= '0;
      tp_shift_past_q   <= 1'b0;
      tp_force_past_q   <= 1'b0;
      tp_busy_past_q    <= 1'b0;
    end else begin
      tp_en_past_q      <= tp_en;
      tp_scan_en_past_q <= {tp_scan_en_past_q[0], scan_en};
      tp_shift_past_q   <= seq_occ_ctrl.shift;
      tp_force_past_q   <= guard_isol_force.force_safe;
      tp_busy_past_q    <= occ_seq_status.capture_busy;
    end
  end

  a_tp_zero_outside_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_en != '0 |-> windows || seq_guard_state == SEQ_HALT);

  a_tp_zero_in_safe_state :
  assert property (@(posedge clk) disable iff (!rst_n) tp_force_past_q |-> tp_en == '0);

  a_tp_change_commit_or_clear :
  assert property (@(posedge clk) disable iff (!rst_n) tp_changed |-> tp_commit || tp_en == '0);

  a_tp_clear_leaving_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_changed && !tp_commit |-> !windows || tp_force_past_q);

  a_tp_commit_after_shift :
  assert property (@(posedge clk) disable iff (!rst_n) tp_commit |-> windows && tp_shift_past_q);

  a_tp_commit_scan_en_high :
  assert property (@(posedge clk) disable iff (!rst_n) tp_commit |-> tp_scan_en_past_q == 2'b11);

  a_tp_commit_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_commit |-> tp_en == (mode_mfg ? access_unit_tp : store_seq_record.head.tp_word));

  a_tp_stable_in_train :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_changed && !tp_force_past_q |-> !tp_busy_past_q);

  a_tp_applied_status :
  assert property (@(posedge clk) disable iff (!rst_n) seq_access_status.tp_applied == tp_en);

  // Stream steps of deterministic slots
  localparam int unsigned STREAM_SLOTS_W = TOPUP_D_W + SHIFT_LEN_W;

  logic [STREAM_SLOTS_W-1:0] stream_count_q;
  logic [STREAM_SLOTS_W-1:0] stream_slots_q;
  logic                      stream_count_first;
  logic [               2:0] decide_recent_q;

  assign stream_count_first = seq_prpg_ctrl.reseed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_count_q  <= '0;
      stream_slots_q  <= '0;
      decide_recent_q <= '0;
    end else begin
      decide_recent_q <= {decide_recent_q[1:0], decide_go};
      if (seq_guard_state == SEQ_IDLE) begin
        stream_count_q <= '0;
        stream_slots_q <= '0;
      end else if (stream_count_first) begin
        stream_count_q <= STREAM_SLOTS_W'(seq_decomp_ctrl.stream_step);
        stream_slots_q <= STREAM_SLOTS_W'(store_seq_record.head.det_patterns)
            * STREAM_SLOTS_W'(access_unit_cfg.len.shift_len);
      end else if (seq_decomp_ctrl.stream_step) begin
        stream_count_q <= stream_count_q + 1'b1;
      end
    end
  end

  a_stream_bist_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_decomp_ctrl.stream_step |-> !mode_mfg && !seq_decomp_ctrl.sample);

  a_stream_before_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_decomp_ctrl.stream_step |=> seq_prpg_ctrl.step || seq_occ_ctrl.stop || !seq_occ_ctrl.run);

  // The attempt's first slice goes with the reseed, and an attempt has
  // exactly D*L of them, the last one marked
  a_stream_first_at_reseed :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_prpg_ctrl.reseed && store_seq_record.head.det_patterns != '0 && !mode_mfg
      |-> seq_decomp_ctrl.stream_step);

  a_stream_in_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_decomp_ctrl.stream_step && !stream_count_first |-> stream_count_q < stream_slots_q);

  a_stream_last_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_decomp_ctrl.stream_step && !stream_count_first
      |-> seq_decomp_ctrl.stream_last == (stream_count_q + 1'b1 == stream_slots_q));

  a_stream_no_step_without_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_go && stream_needed |-> decomp_seq_ready.ready);

  // The unpacker's readiness allows for one slice still in the pipeline
  a_decisions_apart :
  assert property (@(posedge clk) disable iff (!rst_n) decide_go |-> decide_recent_q == '0);

  a_stream_wait_in_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_guard_events.stream_wait |-> seq_guard_state == SEQ_RECORD);

  a_channels_at_reseed :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      seq_decomp_ctrl.channels
  ) |-> seq_prpg_ctrl.reseed || $past(
      seq_guard_state == SEQ_IDLE
  ));

  // Flush of the stream buffer and the unpacker
  a_flush_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_store_ctrl.stream_flush == seq_decomp_ctrl.flush);

  a_flush_at_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_store_ctrl.start || seq_store_ctrl.restart || seq_store_ctrl.stop
      |-> seq_store_ctrl.stream_flush);

  a_flush_no_stream_after :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_decomp_ctrl.flush |=> !seq_decomp_ctrl.stream_step);

endmodule
