// Run sequencer: run state machine and slot decisions
//
// A run walks through I*P windows and a flush window, each of L shift slots of
// four clk cycles, after eight sync and eight warm-up slots in manufacturing
// mode. Every slot
// is decided four cycles ahead of its shift edge, at a slot boundary, where a
// droop pause, a missing record or override, a retry or a stop can hold it
// back, and a deterministic slot of a top-up interval also waits for its
// stream bits. A decided slot then runs a fixed strobe pattern from the slot
// pipeline, and between windows the capture timer places the OCC strobe and
// the scan enable edges and decides the next window's first slot.
module uvl_seq
  import uvl_pkg::*;
#(
    parameter int unsigned SCAN_EN_PART_STAGES = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  store_seq_t                  store_seq_record,
    input  decomp_seq_t                 decomp_seq_ready,
    // Bundles that carry fields for other units or for status only
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                        access_unit_cfg,
    input  cmd_t                        access_unit_cmd,
    input  logic        [TP_GROUPS-1:0] access_unit_tp,
    input  occ_seq_t                    occ_seq_status,
    input  isol_seq_t                   isol_seq_status,
    input  guard_seq_t                  guard_seq_ctrl,
    input  guard_isol_t                 guard_isol_force,
    /* verilator lint_on UNUSEDSIGNAL */
    output seq_store_t                  seq_store_ctrl,
    output seq_prpg_t                   seq_prpg_ctrl,
    output seq_decomp_t                 seq_decomp_ctrl,
    output seq_tester_t                 seq_compact_tester,
    output seq_unload_t                 seq_unload_tag,
    output seq_xmask_t                  seq_xmask_base,
    output seq_occ_t                    seq_occ_ctrl,
    output seq_isol_t                   seq_isol_ctrl,
    output seq_guard_t                  seq_guard_events,
    output seq_state_e                  seq_guard_state,
    output status_t                     seq_access_status,
    output logic        [TP_GROUPS-1:0] tp_en
);

  // Scan enable reaches the partition flops K edges after our own flop
  localparam int unsigned SCAN_EN_K = SCAN_EN_STAGES_BLOCK + SCAN_EN_PART_STAGES;

  // The first slot boundary is at the earliest in the first settle cycle, so
  // the first shift edge comes five edges after the scan enable intent rises.
  // That covers K edges and one settling edge for K up to 3.
  if (SCAN_EN_K > 3) begin : g_scan_en_stages_check
    $error("uvl_seq supports at most two partition scan-enable stages");
  end

  localparam int unsigned DRAIN_W = 6;

  // The last compare of a run reaches the guard a few cycles after the
  // flush window's last sample. We hold the exit for DRAIN_CYCLES so that a
  // retry of the last interval is still taken, which needs the guard to answer
  // within that time.
  localparam int unsigned DRAIN_CYCLES = 36;
  localparam int unsigned FLUSH_DONE_COUNT = 4;

  // State bits
  localparam int unsigned IdleBit = 0;
  localparam int unsigned EntryBit = 1;
  localparam int unsigned SettleBit = 2;
  localparam int unsigned RecordBit = 3;
  localparam int unsigned ShiftBit = 4;
  localparam int unsigned CaptureBit = 5;
  localparam int unsigned DrainBit = 6;
  localparam int unsigned HaltBit = 7;
  localparam int unsigned ExitBit = 8;
  localparam int unsigned CancelBit = 9;

  // Configuration views
  logic [ INTERVAL_W-1:0] interval_last;
  logic [  PATTERN_W-1:0] pattern_last;
  logic [SHIFT_LEN_W-1:0] shift_last;
  logic                   mode_mfg;

  assign interval_last = access_unit_cfg.len.interval_last;
  assign pattern_last  = access_unit_cfg.len.pattern_last;
  assign shift_last    = access_unit_cfg.len.shift_len - 1'b1;
  assign mode_mfg      = (access_unit_cfg.len.mode == MODE_MFG);

  // Registers
  seq_state_e                            state_q;
  seq_state_e                            state_d;
  logic         [$bits(seq_state_e)-1:0] state_decode;
  logic                                  state_onehot;
  logic         [      SLOT_PHASE_W-1:0] slot_phase_q;
  logic         [           DRAIN_W-1:0] drain_count_q;
  logic                                  retry_pending_q;
  logic                                  retry_diag_q;
  logic         [        INTERVAL_W-1:0] retry_interval_q;
  logic                                  stop_pending_q;
  logic                                  run_active_q;

  // Window and capture views
  logic                                  slot_prelude;
  logic                                  slot_sync;
  logic                                  slot_sync_odd;
  logic                                  slot_first;
  logic                                  shift_is_last;
  logic                                  window_load;
  logic                                  window_flush;
  logic                                  window_unload_valid;
  logic         [        INTERVAL_W-1:0] load_interval;
  logic         [         PATTERN_W-1:0] load_pattern;
  logic         [       SHIFT_LEN_W-1:0] load_shift;
  win_tag_t                              window_tag;
  unload_next_t                          window_unload_next;
  logic                                  window_store_diag;
  cap_cfg_t                              capture_cfg;
  logic                                  capture_boundary;
  logic                                  capture_scan_off;
  logic                                  capture_strobe_due;
  logic                                  capture_commit;
  logic                                  capture_release;
  logic                                  capture_scan_rise;

  // Decision points
  logic                                  slot_boundary;
  logic                                  drain_done;
  logic                                  run_windows;
  logic                                  exit_now;
  logic                                  record_missing;
  logic                                  unload_missing;
  logic                                  stream_missing;
  logic                                  stream_needed;

  // Every decode reads state_decode, which is all zero unless state_q is
  // one-hot, so a second hot bit cannot pass for IDLE or for a window state.
  assign state_onehot = (state_q != '0) && ((state_q & (state_q - 1'b1)) == '0);
  assign state_decode = state_onehot ? state_q : '0;

  assign drain_done = (drain_count_q >= DRAIN_W'(DRAIN_CYCLES));
  assign run_windows = state_decode[SettleBit] | state_decode[RecordBit] | state_decode[ShiftBit]
      | state_decode[CaptureBit] | state_decode[DrainBit];

  // A droop warning in manufacturing mode leaves at once, the guard logs it
  assign exit_now = run_windows && (guard_seq_ctrl.exit_run || isol_seq_status.droop_abort);

  // BIST mode waits for the interval's record and for the staged overrides
  // of the pattern that the window unloads
  assign record_missing = !mode_mfg && window_load && !store_seq_record.head_valid;
  assign unload_missing = !mode_mfg && slot_first && window_unload_valid
      && !store_seq_record.unload_ready;

  // and a deterministic slot for the unpacker's next slice
  assign stream_missing = stream_needed && !decomp_seq_ready.ready;

  always_comb begin
    case (1'b1)
      state_decode[SettleBit]: slot_boundary = occ_seq_status.b_edge;
      state_decode[RecordBit], state_decode[ShiftBit], state_decode[DrainBit]:
      slot_boundary = (slot_phase_q == '0);
      state_decode[CaptureBit]: slot_boundary = capture_boundary;
      default: slot_boundary = 1'b0;
    endcase
  end

  // What the slot boundary decides
  logic decide_retry;
  logic decide_stop;
  logic decide_drain_end;
  logic decide_hold;
  logic decide_wait_record;
  logic decide_wait_stream;
  logic decide_go;
  logic decide_interval;
  logic decide_reseed;
  logic decide_capture;

  always_comb begin
    decide_retry       = 1'b0;
    decide_stop        = 1'b0;
    decide_drain_end   = 1'b0;
    decide_hold        = 1'b0;
    decide_wait_record = 1'b0;
    decide_wait_stream = 1'b0;
    decide_go          = 1'b0;
    if (slot_boundary && !exit_now) begin
      if (retry_pending_q) begin
        decide_retry = 1'b1;
      end else if (stop_pending_q) begin
        decide_stop = 1'b1;
      end else if (state_decode[DrainBit]) begin
        decide_drain_end = drain_done;
      end else if (isol_seq_status.pause) begin
        decide_hold = 1'b1;
      end else if (record_missing || unload_missing) begin
        decide_wait_record = 1'b1;
      end else if (stream_missing) begin
        decide_wait_stream = 1'b1;
      end else begin
        decide_go = 1'b1;
      end
    end
  end

  assign decide_interval = decide_go && window_load;
  assign decide_reseed   = decide_interval && !mode_mfg;
  assign decide_capture  = decide_go && !slot_prelude && shift_is_last && !window_flush;

  // State machine
  always_comb begin
    state_d = state_q;
    case (1'b1)
      state_decode[IdleBit]: begin
        if (access_unit_cmd.start) begin
          state_d = SEQ_ENTRY;
        end
      end

      state_decode[EntryBit]: begin
        if (isol_seq_status.cancelled || isol_seq_status.exit_done) begin
          state_d = SEQ_IDLE;
        end else if (guard_seq_ctrl.exit_run) begin
          if (guard_seq_ctrl.qch_timeout || isol_seq_status.entry_done) begin
            state_d = SEQ_EXIT;
          end else begin
            state_d = SEQ_CANCEL;
          end
        end else if (isol_seq_status.entry_done) begin
          state_d = SEQ_SETTLE;
        end
      end

      state_decode[SettleBit], state_decode[RecordBit], state_decode[ShiftBit], state_decode[CaptureBit],
          state_decode[DrainBit]: begin
        if (exit_now || decide_stop || decide_drain_end) begin
          state_d = SEQ_HALT;
        end else if (decide_retry || decide_wait_record || decide_wait_stream) begin
          state_d = SEQ_RECORD;
        end else if (decide_hold) begin
          if (!state_decode[RecordBit]) begin
            state_d = SEQ_SHIFT;
          end
        end else if (decide_go) begin
          if (slot_prelude || !shift_is_last) begin
            state_d = SEQ_SHIFT;
          end else if (window_flush) begin
            state_d = SEQ_DRAIN;
          end else begin
            state_d = SEQ_CAPTURE;
          end
        end
      end

      // The OCC sees the stop in the first halt cycle and is idle in the next.
      // A train that ends by itself leaves the capture state one cycle before
      // its last pulse, which capture_done marks, so we wait that cycle too
      // and the exit starts after the last pulse.
      state_decode[HaltBit]: begin
        if (!occ_seq_status.capture_busy && !occ_seq_status.capture_done) begin
          state_d = SEQ_EXIT;
        end
      end

      state_decode[ExitBit], state_decode[CancelBit]: begin
        if (isol_seq_status.exit_done || isol_seq_status.cancelled) begin
          state_d = SEQ_IDLE;
        end
      end

      // A broken encoding is reported by the guard. During a run we take the
      // exit once the isolation unit has finished the entry or the guard has
      // seen a Q-channel timeout, and cancel the quiesce before that, which is
      // what the isolation unit does with either order in the entry states.
      default: begin
        if (!run_active_q) begin
          state_d = SEQ_IDLE;
        end else if (isol_seq_status.entry_done || guard_seq_ctrl.qch_timeout) begin
          state_d = SEQ_EXIT;
        end else begin
          state_d = SEQ_CANCEL;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Timers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase_q <= '0;
    end else if (slot_boundary) begin
      slot_phase_q <= SLOT_PHASE_W'(1);
    end else begin
      slot_phase_q <= slot_phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_count_q <= '0;
    end else if (!state_d[DrainBit]) begin
      drain_count_q <= '0;
    end else if (!drain_done) begin
      drain_count_q <= drain_count_q + 1'b1;
    end
  end

  // Window counters and tag
  uvl_seq_window u_window (
      .clk                 (clk),
      .rst_n               (rst_n),
      .run_idle            (state_decode[IdleBit]),
      .mode_mfg            (mode_mfg),
      .interval_last       (interval_last),
      .pattern_last        (pattern_last),
      .shift_last          (shift_last),
      .decide_go           (decide_go),
      .decide_retry        (decide_retry),
      .retry_interval      (retry_interval_q),
      .retry_diag          (retry_diag_q),
      .slot_prelude        (slot_prelude),
      .slot_sync           (slot_sync),
      .slot_sync_odd       (slot_sync_odd),
      .slot_first          (slot_first),
      .slot_last           (shift_is_last),
      .window_load         (window_load),
      .window_flush        (window_flush),
      .window_unload_valid (window_unload_valid),
      .window_load_interval(load_interval),
      .window_load_pattern (load_pattern),
      .window_shift        (load_shift),
      .window_tag          (window_tag),
      .window_unload_next  (window_unload_next),
      .window_store_diag   (window_store_diag)
  );

  // Capture timer
  uvl_seq_capture #(
      .SCAN_EN_K(SCAN_EN_K)
  ) u_capture (
      .clk               (clk),
      .rst_n             (rst_n),
      .mode_mfg          (mode_mfg),
      .run_windows       (run_windows),
      .run_idle          (state_decode[IdleBit]),
      .capture_cfg_new   (mode_mfg ? access_unit_cfg.capture : store_seq_record.head.capture),
      .capture_latch     (decide_interval),
      .capture_start     (decide_capture),
      .capture_active    (state_decode[CaptureBit]),
      .capture_abandon   (decide_retry),
      .capture_cfg       (capture_cfg),
      .capture_boundary  (capture_boundary),
      .capture_scan_off  (capture_scan_off),
      .capture_strobe_due(capture_strobe_due),
      .capture_commit    (capture_commit),
      .capture_release   (capture_release),
      .capture_scan_rise (capture_scan_rise)
  );

  // Low-toggle selection of the window being loaded
  logic [NUM_CHAIN_GROUPS-1:0] toggle_selection;

  uvl_seq_toggle u_toggle (
      .clk                  (clk),
      .rst_n                (rst_n),
      .toggle_window_start  (decide_go && slot_first),
      .toggle_interval_start(window_load),
      .toggle_enable        (!mode_mfg && !window_flush),
      .toggle_interval      (load_interval),
      .toggle_share_new     (store_seq_record.head.low_toggle),
      .toggle_selection     (toggle_selection)
  );

  // Stream slots of a top-up interval
  logic                 stream_first;
  logic                 stream_first_last;
  logic                 stream_next;
  logic                 stream_next_last;
  logic [TOPUP_C_W-1:0] stream_channels;
  logic                 slot_stream_pending;

  uvl_seq_stream u_stream (
      .clk                (clk),
      .rst_n              (rst_n),
      .run_idle           (state_decode[IdleBit]),
      .mode_mfg           (mode_mfg),
      .shift_last         (shift_last),
      .window_shift       (load_shift),
      .window_pattern     (load_pattern),
      .window_load        (window_load),
      .window_flush       (window_flush),
      .stream_patterns_new(store_seq_record.head.det_patterns),
      .stream_channels_new(store_seq_record.head.channels),
      .stream_latch       (decide_reseed),
      .stream_pending     (slot_stream_pending),
      .stream_needed      (stream_needed),
      .stream_first       (stream_first),
      .stream_first_last  (stream_first_last),
      .stream_next        (stream_next),
      .stream_next_last   (stream_next_last),
      .stream_channels    (stream_channels)
  );

  // Slot pipeline
  logic                               slot_shift;
  logic                               slot_step;
  logic                               slot_reseed;
  logic                               slot_ring_clear;
  logic        [NUM_CHAIN_GROUPS-1:0] slot_hold_groups;
  logic                               slot_decomp_sample;
  logic                               slot_stream_step;
  logic                               slot_stream_last;
  seq_tester_t                        slot_tester_frame;

  uvl_seq_slot u_slot (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_flush_pipe         (state_d[HaltBit] || state_d[ExitBit] || state_d[IdleBit]),
      .mode_mfg                (mode_mfg),
      .decide_go               (decide_go),
      .decide_reseed           (decide_reseed),
      .decide_stream_first     (decide_reseed && stream_first),
      .decide_stream_first_last(decide_reseed && stream_first_last),
      .decide_stream_next      (decide_go && stream_next),
      .decide_stream_next_last (decide_go && stream_next_last),
      .slot_prelude            (slot_prelude),
      .slot_sync               (slot_sync),
      .slot_sync_odd           (slot_sync_odd),
      .slot_hold               (!slot_prelude && !shift_is_last),
      .slot_clear              (mode_mfg && state_d[SettleBit] && !state_decode[SettleBit]),
      .slot_selection          (toggle_selection),
      .slot_shift              (slot_shift),
      .slot_step               (slot_step),
      .slot_reseed             (slot_reseed),
      .slot_ring_clear         (slot_ring_clear),
      .slot_hold_groups        (slot_hold_groups),
      .slot_decomp_sample      (slot_decomp_sample),
      .slot_stream_step        (slot_stream_step),
      .slot_stream_last        (slot_stream_last),
      .slot_stream_pending     (slot_stream_pending),
      .slot_tester_frame       (slot_tester_frame)
  );

  // Retry and stop requests wait for the next slot boundary
  // A manufacturing run has no compare, so a retry order there can only come
  // from a broken guard and is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_pending_q  <= 1'b0;
      retry_diag_q     <= 1'b0;
      retry_interval_q <= '0;
      stop_pending_q   <= 1'b0;
    end else if (!run_windows) begin
      retry_pending_q <= 1'b0;
      stop_pending_q  <= 1'b0;
    end else begin
      if (guard_seq_ctrl.retry && !mode_mfg) begin
        retry_pending_q  <= 1'b1;
        retry_diag_q     <= guard_seq_ctrl.retry_diag;
        retry_interval_q <= guard_seq_ctrl.retry_interval;
      end else if (decide_retry) begin
        retry_pending_q <= 1'b0;
      end
      if (guard_seq_ctrl.stop) begin
        stop_pending_q <= 1'b1;
      end
    end
  end

  // Scan enable intent
  // It rises on entering the settle state, falls at the last shift edge of a
  // capturing window and rises again at the last capture pulse, so the port
  // follows one edge later.
  logic scan_en_q;
  logic scan_en_d;

  always_comb begin
    scan_en_d = scan_en_q;
    if (!(state_d[SettleBit] || state_d[RecordBit] || state_d[ShiftBit] || state_d[CaptureBit]
        || state_d[DrainBit])) begin
      scan_en_d = 1'b0;
    end else if (state_d[SettleBit] && !state_decode[SettleBit]) begin
      scan_en_d = 1'b1;
    end else if (capture_scan_off) begin
      scan_en_d = 1'b0;
    end else if (capture_scan_rise) begin
      scan_en_d = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_en_q <= 1'b0;
    end else begin
      scan_en_q <= scan_en_d;
    end
  end

  // Control outputs
  logic                  entry_q;
  logic                  cancel_q;
  logic                  exit_q;
  logic                  windows_q;
  logic                  occ_run_q;
  logic                  occ_stop_q;
  logic                  occ_capture_q;
  logic                  store_start_q;
  logic                  store_restart_q;
  logic                  store_stop_q;
  logic                  store_release_q;
  logic                  stream_flush_q;
  logic                  stream_wait_q;
  logic [INTERVAL_W-1:0] store_first_q;
  logic                  xmask_commit_q;
  logic                  window_start_q;
  logic                  retry_start_q;
  logic                  progress_q;
  logic                  flush_done_q;
  logic                  windows_d;
  logic                  leaving_windows;

  assign windows_d = state_d[SettleBit] | state_d[RecordBit] | state_d[ShiftBit]
      | state_d[CaptureBit] | state_d[DrainBit];

  assign leaving_windows = (state_d[HaltBit] || state_d[ExitBit] || state_d[CancelBit])
      && !(state_decode[HaltBit] || state_decode[ExitBit] || state_decode[CancelBit]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q         <= 1'b0;
      cancel_q        <= 1'b0;
      exit_q          <= 1'b0;
      windows_q       <= 1'b0;
      occ_run_q       <= 1'b0;
      occ_stop_q      <= 1'b0;
      occ_capture_q   <= 1'b0;
      store_start_q   <= 1'b0;
      store_restart_q <= 1'b0;
      store_stop_q    <= 1'b0;
      store_release_q <= 1'b0;
      stream_flush_q  <= 1'b0;
      stream_wait_q   <= 1'b0;
      xmask_commit_q  <= 1'b0;
      window_start_q  <= 1'b0;
      retry_start_q   <= 1'b0;
      progress_q      <= 1'b0;
      flush_done_q    <= 1'b0;
      run_active_q    <= 1'b0;
    end else begin
      entry_q <= !state_d[IdleBit];
      cancel_q <= state_d[CancelBit];
      exit_q <= state_d[ExitBit];
      windows_q <= windows_d;
      occ_run_q <= windows_d;
      occ_stop_q <= state_d[HaltBit];
      occ_capture_q <= capture_strobe_due && state_d[CaptureBit];
      store_start_q <= state_decode[IdleBit] && state_d[EntryBit];
      store_restart_q <= decide_retry;
      store_stop_q <= leaving_windows && !mode_mfg;
      store_release_q <= capture_release && !exit_now && !mode_mfg;
      stream_flush_q <= (state_decode[IdleBit] && state_d[EntryBit]) || decide_retry
          || leaving_windows;
      stream_wait_q <= state_d[RecordBit] && (decide_wait_stream || (stream_wait_q && !slot_boundary));
      xmask_commit_q <= capture_commit && !exit_now;
      window_start_q <= decide_go && slot_first;
      retry_start_q <= decide_retry;
      progress_q <= slot_shift | slot_step | slot_tester_frame.sync | occ_capture_q
          | (state_d != state_q);
      flush_done_q <= state_decode[DrainBit] && (drain_count_q == DRAIN_W'(FLUSH_DONE_COUNT));
      run_active_q <= !state_d[IdleBit];
    end
  end

  // Test-point word
  // The word is taken with the interval's first slot decision and shown from
  // that slot's shift strobe, one edge before its shift edge, where scan enable
  // is high and no train runs. Once the exit is ordered nothing new is shown.
  // The word stays through the halt, so a train that an exit cuts short keeps
  // it, and is cleared in every other state and in the safe state.
  logic [TP_GROUPS-1:0] tp_next_q;
  logic [TP_GROUPS-1:0] tp_en_q;
  logic                 tp_pending_q;
  logic                 tp_commit_q;
  logic                 tp_hold;
  logic                 tp_apply;

  assign tp_hold  = windows_d | state_d[HaltBit];
  assign tp_apply = tp_pending_q && slot_shift && windows_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_next_q    <= '0;
      tp_pending_q <= 1'b0;
    end else if (!tp_hold || guard_isol_force.force_safe) begin
      tp_pending_q <= 1'b0;
    end else if (decide_interval) begin
      tp_next_q    <= mode_mfg ? access_unit_tp : store_seq_record.head.tp_word;
      tp_pending_q <= 1'b1;
    end else if (tp_apply) begin
      tp_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_en_q     <= '0;
      tp_commit_q <= 1'b0;
    end else if (!tp_hold || guard_isol_force.force_safe) begin
      tp_en_q     <= '0;
      tp_commit_q <= 1'b0;
    end else begin
      tp_commit_q <= tp_apply;
      if (tp_apply) begin
        tp_en_q <= tp_next_q;
      end
    end
  end

  assign tp_en = tp_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_first_q <= '0;
    end else if (decide_retry) begin
      store_first_q <= retry_interval_q;
    end else if (state_decode[IdleBit] && state_d[EntryBit]) begin
      store_first_q <= '0;
    end
  end

  // Output bundles
  always_comb begin
    seq_store_ctrl                = '0;
    seq_store_ctrl.start          = store_start_q;
    seq_store_ctrl.restart        = store_restart_q;
    seq_store_ctrl.stop           = store_stop_q;
    seq_store_ctrl.first_index    = store_first_q;
    seq_store_ctrl.release_stage  = store_release_q;
    seq_store_ctrl.diag           = window_store_diag;
    seq_store_ctrl.unload_next    = window_unload_next;
    seq_store_ctrl.stream_flush   = stream_flush_q;

    seq_prpg_ctrl                 = '0;
    seq_prpg_ctrl.clear           = slot_ring_clear;
    seq_prpg_ctrl.reseed          = slot_reseed;
    seq_prpg_ctrl.step            = slot_step;
    seq_prpg_ctrl.hold_groups     = slot_hold_groups;

    seq_decomp_ctrl               = '0;
    seq_decomp_ctrl.sample        = slot_decomp_sample;
    seq_decomp_ctrl.stream_step   = slot_stream_step;
    seq_decomp_ctrl.stream_last   = slot_stream_last;
    seq_decomp_ctrl.channels      = stream_channels;
    seq_decomp_ctrl.flush         = stream_flush_q;
    seq_compact_tester            = slot_tester_frame;

    seq_unload_tag                = '0;
    seq_unload_tag.sample         = slot_shift;
    seq_unload_tag.tag            = window_tag;

    seq_xmask_base                = '0;
    seq_xmask_base.commit         = xmask_commit_q;

    seq_occ_ctrl                  = '0;
    seq_occ_ctrl.run              = occ_run_q;
    seq_occ_ctrl.shift            = slot_shift;
    seq_occ_ctrl.capture          = occ_capture_q;
    seq_occ_ctrl.capture_cfg      = capture_cfg;
    seq_occ_ctrl.stop             = occ_stop_q;

    seq_isol_ctrl                 = '0;
    seq_isol_ctrl.entry           = entry_q;
    seq_isol_ctrl.cancel          = cancel_q;
    seq_isol_ctrl.exit            = exit_q;
    seq_isol_ctrl.scan_en         = scan_en_q;
    seq_isol_ctrl.windows         = windows_q;

    seq_guard_events              = '0;
    seq_guard_events.run_active   = run_active_q;
    seq_guard_events.load_commit  = slot_reseed;
    seq_guard_events.pending_load = xmask_commit_q;
    seq_guard_events.window_start = window_start_q;
    seq_guard_events.retry_start  = retry_start_q;
    seq_guard_events.progress     = progress_q;
    seq_guard_events.record_wait  = state_decode[RecordBit];
    seq_guard_events.stream_wait  = stream_wait_q;
    seq_guard_events.flush_done   = flush_done_q;
    seq_guard_events.interval     = load_interval;
    seq_guard_events.tp_commit    = tp_commit_q;

    seq_access_status             = '0;
    seq_access_status.run_active  = run_active_q;
    seq_access_status.isol_busy   = entry_q;
    seq_access_status.interval    = load_interval;
    seq_access_status.pattern     = load_pattern;
    seq_access_status.tp_applied  = tp_en_q;
  end

  assign seq_guard_state = state_q;

endmodule
