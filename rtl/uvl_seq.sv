// Run sequencer: run state machine, window, pattern and shift counters
//
// A run walks through I*P windows and a flush window, each of L shift slots of
// four clk cycles. Every slot is decided four cycles ahead of its shift edge,
// at a slot boundary, where a droop pause, a missing record, a retry or a stop
// can hold it back. A decided slot then runs a fixed strobe pattern: reseed and
// an extra ring step at a window that starts an interval, sample and shift
// strobes one cycle before the shift edge, and the ring step two cycles after.
// Between windows the capture timer places the OCC strobe and the scan enable
// edges and decides the next window's first slot.
module uvl_seq
  import uvl_pkg::*;
#(
    parameter int unsigned SCAN_EN_PART_STAGES = 1
) (
    input  logic        clk,
    input  logic        rst_n,
    // Bundles that carry fields for other units or for status only
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t        access_unit_cfg,
    input  cmd_t        access_unit_cmd,
    input  store_seq_t  store_seq_record,
    input  occ_seq_t    occ_seq_status,
    input  isol_seq_t   isol_seq_status,
    input  guard_seq_t  guard_seq_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output seq_store_t  seq_store_ctrl,
    output seq_prpg_t   seq_prpg_ctrl,
    output seq_unload_t seq_unload_tag,
    output seq_xmask_t  seq_xmask_base,
    output seq_occ_t    seq_occ_ctrl,
    output seq_isol_t   seq_isol_ctrl,
    output seq_guard_t  seq_guard_events,
    output seq_state_e  seq_guard_state,
    output status_t     seq_access_status
);

  // Scan enable reaches the partition flops K edges after our own flop
  localparam int unsigned SCAN_EN_K = SCAN_EN_STAGES_BLOCK + SCAN_EN_PART_STAGES;

  // The first slot boundary is at the earliest in the first settle cycle, so
  // the first shift edge comes five edges after the scan enable intent rises.
  // That covers K edges and one settling edge for K up to 3.
  if (SCAN_EN_K > 3) begin : g_scan_en_stages_check
    $error("uvl_seq supports at most two partition scan-enable stages");
  end

  localparam int unsigned TIMER_W = 5;
  localparam int unsigned DRAIN_W = 6;
  localparam int unsigned RISE_W = 24;

  // The last compare of a run reaches the guard a few cycles after the
  // flush window's last sample. We hold the exit for DRAIN_CYCLES so that a
  // retry of the last interval is still taken, which needs the guard to answer
  // within that time.
  localparam int unsigned DRAIN_CYCLES = 36;
  localparam int unsigned FLUSH_DONE_COUNT = 4;

  // Capture timer values, counted from 4 at the cycle that ends at the last
  // shift edge of the window
  localparam logic [TIMER_W-1:0] TimerStart = TIMER_W'(1);
  localparam logic [TIMER_W-1:0] TimerScanOff = TIMER_W'(4);
  localparam logic [TIMER_W-1:0] TimerCapture = TIMER_W'(SCAN_EN_K + 2);
  localparam logic [TIMER_W-1:0] TimerCommit = TIMER_W'(4);
  localparam logic [TIMER_W-1:0] TimerRelease = TIMER_W'(5);

  // Slot pipeline taps, counted in cycles after the decision cycle
  localparam int unsigned SLOT_PIPE_W = 6;
  localparam int unsigned SlotShiftTap = 2;
  localparam int unsigned SlotStepTap = 5;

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

  // Capture window arithmetic
  // tl is the last pulse and d the next shift edge, both in clk edges after
  // the last shift edge. They are worked out once per interval, when the
  // capture setting is latched.
  cap_cfg_t               capture_cfg_new;
  logic     [TIMER_W-1:0] capture_last_new;
  logic     [TIMER_W-1:0] capture_next_new;

  assign capture_cfg_new = mode_mfg ? access_unit_cfg.capture : store_seq_record.head.capture;

  always_comb begin
    logic [TIMER_W-1:0] first_pulse;
    logic [TIMER_W-1:0] first_pulse_even;
    logic [TIMER_W-1:0] last_a;
    logic [TIMER_W-1:0] start_b;
    logic [TIMER_W-1:0] last_b;
    logic [TIMER_W-1:0] next_raw;

    start_b          = '0;
    first_pulse      = TIMER_W'(SCAN_EN_K + 1);
    first_pulse_even = first_pulse + TIMER_W'(first_pulse[0]);
    if (capture_cfg_new.b_first) begin
      last_b = first_pulse_even + TIMER_W'({capture_cfg_new.pulses_b_m1, 1'b0});
      last_a = first_pulse_even + TIMER_W'(capture_cfg_new.stagger)
          + TIMER_W'(capture_cfg_new.pulses_a_m1);
    end else begin
      last_a  = first_pulse + TIMER_W'(capture_cfg_new.pulses_a_m1);
      start_b = first_pulse + TIMER_W'(capture_cfg_new.stagger);
      start_b = start_b + TIMER_W'(start_b[0]);
      last_b  = start_b + TIMER_W'({capture_cfg_new.pulses_b_m1, 1'b0});
    end
    capture_last_new = (last_a > last_b) ? last_a : last_b;
    next_raw         = capture_last_new + TIMER_W'(SCAN_EN_K + 1);

    // Manufacturing mode keeps the tester on its slot grid
    if (mode_mfg) begin
      capture_next_new = (next_raw + TIMER_W'(3)) & ~TIMER_W'(3);
    end else begin
      capture_next_new = next_raw + TIMER_W'(next_raw[0]);
    end
  end

  // Registers
  seq_state_e                    state_q;
  seq_state_e                    state_d;
  logic       [SLOT_PHASE_W-1:0] slot_phase_q;
  logic       [     TIMER_W-1:0] capture_timer_q;
  logic       [     DRAIN_W-1:0] drain_count_q;
  logic       [ SLOT_PIPE_W-1:0] slot_pipe_q;
  logic                          reseed_q;
  logic                          prestep_q;
  logic       [ SHIFT_LEN_W-1:0] shift_count_q;
  logic       [  INTERVAL_W-1:0] load_interval_q;
  logic       [   PATTERN_W-1:0] load_pattern_q;
  logic                          unload_valid_q;
  logic       [  INTERVAL_W-1:0] unload_interval_q;
  logic       [   PATTERN_W-1:0] unload_pattern_q;
  logic                          flush_q;
  logic                          commit_pending_q;
  cap_cfg_t                      capture_cfg_q;
  logic       [     TIMER_W-1:0] capture_last_q;
  logic       [     TIMER_W-1:0] capture_next_q;
  logic                          retry_pending_q;
  logic       [  INTERVAL_W-1:0] retry_interval_q;
  logic                          stop_pending_q;
  win_tag_t                      tag_q;
  logic                          run_active_q;

  // Decision points
  logic                          slot_boundary;
  logic                          drain_done;
  logic                          window_load;
  logic                          shift_is_last;
  logic                          run_windows;
  logic                          exit_now;

  assign drain_done = (drain_count_q >= DRAIN_W'(DRAIN_CYCLES));
  assign window_load = (shift_count_q == '0) && (load_pattern_q == '0) && !flush_q;
  assign shift_is_last = (shift_count_q == shift_last);
  assign run_windows = state_q[SettleBit] | state_q[RecordBit] | state_q[ShiftBit]
      | state_q[CaptureBit] | state_q[DrainBit];
  assign exit_now = run_windows && guard_seq_ctrl.exit_run;

  always_comb begin
    case (1'b1)
      state_q[SettleBit]: slot_boundary = occ_seq_status.b_edge;
      state_q[RecordBit], state_q[ShiftBit], state_q[DrainBit]:
      slot_boundary = (slot_phase_q == '0);
      state_q[CaptureBit]: slot_boundary = (capture_timer_q == capture_next_q);
      default: slot_boundary = 1'b0;
    endcase
  end

  // What the slot boundary decides
  logic decide_retry;
  logic decide_stop;
  logic decide_drain_end;
  logic decide_hold;
  logic decide_wait_record;
  logic decide_go;
  logic decide_reseed;

  always_comb begin
    decide_retry       = 1'b0;
    decide_stop        = 1'b0;
    decide_drain_end   = 1'b0;
    decide_hold        = 1'b0;
    decide_wait_record = 1'b0;
    decide_go          = 1'b0;
    if (slot_boundary && !exit_now) begin
      if (retry_pending_q) begin
        decide_retry = 1'b1;
      end else if (stop_pending_q) begin
        decide_stop = 1'b1;
      end else if (state_q[DrainBit]) begin
        decide_drain_end = drain_done;
      end else if (isol_seq_status.pause) begin
        decide_hold = 1'b1;
      end else if (window_load && !store_seq_record.head_valid) begin
        decide_wait_record = 1'b1;
      end else begin
        decide_go = 1'b1;
      end
    end
  end

  assign decide_reseed = decide_go && window_load;

  // State machine
  always_comb begin
    state_d = state_q;
    case (1'b1)
      state_q[IdleBit]: begin
        if (access_unit_cmd.start) begin
          state_d = SEQ_ENTRY;
        end
      end

      state_q[EntryBit]: begin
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

      state_q[SettleBit], state_q[RecordBit], state_q[ShiftBit], state_q[CaptureBit],
          state_q[DrainBit]: begin
        if (exit_now || decide_stop || decide_drain_end) begin
          state_d = SEQ_HALT;
        end else if (decide_retry || decide_wait_record) begin
          state_d = SEQ_RECORD;
        end else if (decide_hold) begin
          if (!state_q[RecordBit]) begin
            state_d = SEQ_SHIFT;
          end
        end else if (decide_go) begin
          if (!shift_is_last) begin
            state_d = SEQ_SHIFT;
          end else if (flush_q) begin
            state_d = SEQ_DRAIN;
          end else begin
            state_d = SEQ_CAPTURE;
          end
        end
      end

      // The OCC sees the stop in the first halt cycle and is idle in the next
      state_q[HaltBit]: begin
        if (!occ_seq_status.capture_busy) begin
          state_d = SEQ_EXIT;
        end
      end

      state_q[ExitBit], state_q[CancelBit]: begin
        if (isol_seq_status.exit_done || isol_seq_status.cancelled) begin
          state_d = SEQ_IDLE;
        end
      end

      // A broken encoding takes the exit if a run was active, the guard
      // reports it
      default: begin
        state_d = run_active_q ? SEQ_EXIT : SEQ_IDLE;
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
      capture_timer_q <= '0;
    end else if (decide_go && shift_is_last && !flush_q) begin
      capture_timer_q <= TimerStart;
    end else if (state_q[CaptureBit]) begin
      capture_timer_q <= capture_timer_q + 1'b1;
    end
  end

  // A one-shift window latches its interval's setting at the same slot
  logic [TIMER_W-1:0] capture_last;

  assign capture_last = decide_reseed ? capture_last_new : capture_last_q;

  // Scan enable rise schedule
  // The rise can come one cycle after the decision of the next window's first
  // slot, which may already start the next capture or latch the next
  // interval's setting. Each capture therefore sets a bit in a shift register
  // when it starts, and bit 0 raises the scan enable.
  logic [RISE_W-1:0] scan_en_rise_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_en_rise_q <= '0;
    end else if (!run_windows) begin
      scan_en_rise_q <= '0;
    end else if (decide_go && shift_is_last && !flush_q) begin
      scan_en_rise_q <= (scan_en_rise_q >> 1) | (RISE_W'(1) << (capture_last + TIMER_W'(3)));
    end else begin
      scan_en_rise_q <= scan_en_rise_q >> 1;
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

  // Slot pipeline
  logic slot_shift;
  logic slot_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_pipe_q <= '0;
      reseed_q    <= 1'b0;
      prestep_q   <= 1'b0;
    end else if (state_d[HaltBit] || state_d[ExitBit] || state_d[IdleBit]) begin
      slot_pipe_q <= '0;
      reseed_q    <= 1'b0;
      prestep_q   <= 1'b0;
    end else begin
      slot_pipe_q <= {slot_pipe_q[SLOT_PIPE_W-2:0], decide_go};
      reseed_q    <= decide_reseed;
      prestep_q   <= reseed_q;
    end
  end

  assign slot_shift = slot_pipe_q[SlotShiftTap];
  assign slot_step  = slot_pipe_q[SlotStepTap] | prestep_q;

  // Window counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_count_q     <= '0;
      load_interval_q   <= '0;
      load_pattern_q    <= '0;
      unload_valid_q    <= 1'b0;
      unload_interval_q <= '0;
      unload_pattern_q  <= '0;
      flush_q           <= 1'b0;
    end else if (state_q[IdleBit]) begin
      shift_count_q     <= '0;
      load_interval_q   <= '0;
      load_pattern_q    <= '0;
      unload_valid_q    <= 1'b0;
      unload_interval_q <= '0;
      unload_pattern_q  <= '0;
      flush_q           <= 1'b0;
    end else if (decide_retry) begin
      shift_count_q   <= '0;
      load_interval_q <= retry_interval_q;
      load_pattern_q  <= '0;
      unload_valid_q  <= 1'b0;
      flush_q         <= 1'b0;
    end else if (decide_go) begin
      if (!shift_is_last) begin
        shift_count_q <= shift_count_q + 1'b1;
      end else begin
        shift_count_q <= '0;
        if (!flush_q) begin
          unload_valid_q    <= 1'b1;
          unload_interval_q <= load_interval_q;
          unload_pattern_q  <= load_pattern_q;
          if (load_pattern_q != pattern_last) begin
            load_pattern_q <= load_pattern_q + 1'b1;
          end else if (load_interval_q != interval_last) begin
            load_pattern_q  <= '0;
            load_interval_q <= load_interval_q + 1'b1;
          end else begin
            flush_q <= 1'b1;
          end
        end
      end
    end
  end

  // Unload tag of the slot, held until the next slot is decided
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (decide_go) begin
      tag_q.unload_valid  <= unload_valid_q;
      tag_q.diag          <= 1'b0;
      tag_q.interval      <= unload_interval_q;
      tag_q.pattern       <= unload_pattern_q;
      tag_q.pattern_first <= (unload_pattern_q == '0);
      tag_q.pattern_last  <= (unload_pattern_q == pattern_last);
      tag_q.slot_first    <= (shift_count_q == '0);
      tag_q.slot_last     <= shift_is_last;
    end
  end

  // Interval capture setting, latched with the reseed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_cfg_q  <= '0;
      capture_last_q <= '0;
      capture_next_q <= '0;
    end else if (decide_reseed) begin
      capture_cfg_q  <= capture_cfg_new;
      capture_last_q <= capture_last_new;
      capture_next_q <= capture_next_new;
    end
  end

  // Shadow loads wait for the capture of the window that reseeded
  logic capture_commit;
  logic capture_release;

  assign capture_commit  = state_q[CaptureBit] && (capture_timer_q == TimerCommit)
      && commit_pending_q;
  assign capture_release = state_q[CaptureBit] && (capture_timer_q == TimerRelease)
      && commit_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q <= 1'b0;
    end else if (state_q[IdleBit] || decide_retry) begin
      commit_pending_q <= 1'b0;
    end else if (decide_reseed) begin
      commit_pending_q <= 1'b1;
    end else if (capture_release) begin
      commit_pending_q <= 1'b0;
    end
  end

  // Retry and stop requests wait for the next slot boundary
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_pending_q  <= 1'b0;
      retry_interval_q <= '0;
      stop_pending_q   <= 1'b0;
    end else if (!run_windows) begin
      retry_pending_q <= 1'b0;
      stop_pending_q  <= 1'b0;
    end else begin
      if (guard_seq_ctrl.retry) begin
        retry_pending_q  <= 1'b1;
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
    end else if (state_d[SettleBit] && !state_q[SettleBit]) begin
      scan_en_d = 1'b1;
    end else if (state_q[CaptureBit] && (capture_timer_q == TimerScanOff)) begin
      scan_en_d = 1'b0;
    end else if (scan_en_rise_q[0]) begin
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
  logic [INTERVAL_W-1:0] store_first_q;
  logic                  xmask_commit_q;
  logic                  window_start_q;
  logic                  retry_start_q;
  logic                  progress_q;
  logic                  flush_done_q;
  logic                  leaving_windows;

  assign leaving_windows = (state_d[HaltBit] || state_d[ExitBit] || state_d[CancelBit])
      && !(state_q[HaltBit] || state_q[ExitBit] || state_q[CancelBit]);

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
      windows_q       <= state_d[SettleBit] | state_d[RecordBit] | state_d[ShiftBit]
          | state_d[CaptureBit] | state_d[DrainBit];
      occ_run_q       <= state_d[SettleBit] | state_d[RecordBit] | state_d[ShiftBit]
          | state_d[CaptureBit] | state_d[DrainBit];
      occ_stop_q <= state_d[HaltBit];
      occ_capture_q   <= state_q[CaptureBit] && state_d[CaptureBit]
          && (capture_timer_q == TimerCapture);
      store_start_q <= state_q[IdleBit] && state_d[EntryBit];
      store_restart_q <= decide_retry;
      store_stop_q <= leaving_windows;
      store_release_q <= capture_release && !exit_now;
      xmask_commit_q <= capture_commit && !exit_now;
      window_start_q <= decide_go && (shift_count_q == '0);
      retry_start_q <= decide_retry;
      progress_q <= slot_shift | occ_capture_q | (state_d != state_q);
      flush_done_q <= state_q[DrainBit] && (drain_count_q == DRAIN_W'(FLUSH_DONE_COUNT));
      run_active_q <= !state_d[IdleBit];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_first_q <= '0;
    end else if (decide_retry) begin
      store_first_q <= retry_interval_q;
    end else if (state_q[IdleBit] && state_d[EntryBit]) begin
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
    seq_store_ctrl.last_index     = interval_last;
    seq_store_ctrl.release_stage  = store_release_q;

    seq_prpg_ctrl                 = '0;
    seq_prpg_ctrl.reseed          = reseed_q;
    seq_prpg_ctrl.step            = slot_step;
    seq_prpg_ctrl.seed            = store_seq_record.head.seed;
    seq_prpg_ctrl.hold_groups     = '0;

    seq_unload_tag                = '0;
    seq_unload_tag.sample         = slot_shift;
    seq_unload_tag.tag            = tag_q;

    seq_xmask_base                = '0;
    seq_xmask_base.commit         = xmask_commit_q;
    seq_xmask_base.mask           = store_seq_record.head.mask;

    seq_occ_ctrl                  = '0;
    seq_occ_ctrl.run              = occ_run_q;
    seq_occ_ctrl.shift            = slot_shift;
    seq_occ_ctrl.capture          = occ_capture_q;
    seq_occ_ctrl.capture_cfg      = capture_cfg_q;
    seq_occ_ctrl.stop             = occ_stop_q;

    seq_isol_ctrl                 = '0;
    seq_isol_ctrl.entry           = entry_q;
    seq_isol_ctrl.cancel          = cancel_q;
    seq_isol_ctrl.exit            = exit_q;
    seq_isol_ctrl.scan_en         = scan_en_q;
    seq_isol_ctrl.windows         = windows_q;

    seq_guard_events              = '0;
    seq_guard_events.run_active   = run_active_q;
    seq_guard_events.load_commit  = reseed_q;
    seq_guard_events.pending_load = xmask_commit_q;
    seq_guard_events.window_start = window_start_q;
    seq_guard_events.retry_start  = retry_start_q;
    seq_guard_events.progress     = progress_q;
    seq_guard_events.record_wait  = state_q[RecordBit];
    seq_guard_events.flush_done   = flush_done_q;
    seq_guard_events.interval     = load_interval_q;

    seq_access_status             = '0;
    seq_access_status.run_active  = run_active_q;
    seq_access_status.isol_busy   = entry_q;
    seq_access_status.interval    = load_interval_q;
    seq_access_status.pattern     = load_pattern_q;
  end

  assign seq_guard_state = state_q;

endmodule
