// Sequencer test environment for one partition scan-enable depth
module seq_env
  import uvl_pkg::*;
#(
    parameter int unsigned PART_STAGES = 1,
    parameter bit          REAL_OCC    = 1'b0,
    // Keeps one case of the program, or every case when empty
    parameter string       TestCase    = ""
) (
    input  logic clk,
    input  logic clk_b,
    input  int   seed,
    output logic done,
    output int   errors
);

  localparam int K = 1 + PART_STAGES;
  localparam int HIST = 1024;
  localparam int DRAIN_LIMIT = 60;

  // DUT
  logic                         rst_n;
  cfg_t                         cfg;
  cmd_t                         cmd;
  store_seq_t                   store;
  // Record index of the head stage, which the store keeps for the guard
  logic        [INTERVAL_W-1:0] head_index;
  occ_seq_t                     occ;
  isol_seq_t                    isol;
  guard_seq_t                   guard;
  seq_store_t                   to_store;
  seq_prpg_t                    to_prpg;
  seq_decomp_t                  to_decomp_ctrl;
  logic                         to_decomp;
  decomp_seq_t                  from_decomp;
  seq_tester_t                  to_tester;
  seq_unload_t                  to_unload;
  seq_xmask_t                   to_xmask;
  seq_occ_t                     to_occ;
  seq_isol_t                    to_isol;
  seq_guard_t                   to_guard;
  seq_state_e                   state;
  status_t                      status;
  logic        [ TP_GROUPS-1:0] tp_mfg;
  guard_isol_t                  force_safe;
  logic        [ TP_GROUPS-1:0] tp_en;

  uvl_seq #(
      .SCAN_EN_PART_STAGES(PART_STAGES)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .access_unit_cfg   (cfg),
      .access_unit_cmd   (cmd),
      .access_unit_tp    (tp_mfg),
      .store_seq_record  (store),
      .decomp_seq_ready  (from_decomp),
      .occ_seq_status    (occ),
      .isol_seq_status   (isol),
      .guard_seq_ctrl    (guard),
      .guard_isol_force  (force_safe),
      .seq_store_ctrl    (to_store),
      .seq_prpg_ctrl     (to_prpg),
      .seq_decomp_ctrl   (to_decomp_ctrl),
      .seq_compact_tester(to_tester),
      .seq_unload_tag    (to_unload),
      .seq_xmask_base    (to_xmask),
      .seq_occ_ctrl      (to_occ),
      .seq_isol_ctrl     (to_isol),
      .seq_guard_events  (to_guard),
      .seq_guard_state   (state),
      .seq_access_status (status),
      .tp_en             (tp_en)
  );

  assign to_decomp = to_decomp_ctrl.sample;

  // Reporting
  int cyc;
  initial errors = 0;

  function automatic void fail(input string what);
    errors++;
    if (errors < 20) begin
      $display("K=%0d cycle %0d: ERROR %s", K, cyc, what);
    end
  endfunction

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  // Spec capture window, offsets in clk edges after the last shift edge
  typedef struct packed {
    int unsigned last;
    int unsigned next;
    logic [31:0] a_mask;
    logic [31:0] b_mask;
  } plan_t;

  function automatic plan_t plan_capture(input cap_cfg_t c, input bit mfg);
    plan_t p;
    int t0, b_start, a_start;
    p  = '0;
    t0 = K + 1;
    if (c.b_first) begin
      if (t0 % 2 != 0) t0++;
      b_start = t0;
      a_start = t0 + int'(c.stagger);
    end else begin
      a_start = t0;
      b_start = t0 + int'(c.stagger);
      if (b_start % 2 != 0) b_start++;
    end
    for (int j = 0; j <= int'(c.pulses_a_m1); j++) p.a_mask[a_start+j] = 1'b1;
    for (int j = 0; j <= int'(c.pulses_b_m1); j++) p.b_mask[b_start+2*j] = 1'b1;
    for (int t = 0; t < 32; t++) if (p.a_mask[t] || p.b_mask[t]) p.last = t;
    p.next = p.last + K + 1;
    if (mfg) while (p.next % 4 != 0) p.next++;
    else if (p.next % 2 != 0) p.next++;
    return p;
  endfunction

  // Test settings
  int run_i, run_p, run_l;
  bit       run_mfg;
  cap_cfg_t rec_cap [16];
  cap_cfg_t mfg_cap [16];
  int fetch_min, fetch_max;
  int                   pause_rate;  // percent chance per 16 cycles to start a pause
  int                   entry_delay;
  bit                   entry_deny;
  int                   retry_on_interval;  // -1 for none
  logic [TOPUP_D_W-1:0] rec_d                                                        [16];
  logic [TOPUP_C_W-1:0] rec_c                                                        [16];
  int                   stream_delay_min;
  int                   stream_delay_max;
  bit                   retry_diag_mode;
  int                   ready_delay_max;  // 0 for overrides always staged
  int                   droop_abort_at;  // -1 for none
  logic [          2:0] rec_toggle                                                   [16];
  logic [TP_GROUPS-1:0] rec_tp                                                       [16];
  bit                   retry_done;
  int                   exit_at_cycle;  // -1 for none
  bit                   qch_timeout_mode;

  // Store model
  int                   stage_q                                                      [ $];
  int next_fetch, last_fetch, fetch_wait;
  bit           store_active;
  int           ready_left;
  unload_next_t next_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q.delete();
      store_active <= 1'b0;
      store        <= '0;
      ready_left = 0;
      next_seen  = '0;
    end else begin
      // Overrides of the next unload staged after a random delay
      if (to_store.start || to_store.restart || to_store.unload_next != next_seen)
        ready_left = (ready_delay_max > 0) ? ($urandom % (ready_delay_max + 1)) : 0;
      else if (ready_left > 0) ready_left--;
      next_seen = to_store.unload_next;
      store.unload_ready <= (ready_left == 0);

      if (to_store.start) begin
        stage_q.delete();
        store_active = 1'b1;
        next_fetch   = int'(to_store.first_index);
        last_fetch   = int'(cfg.len.interval_last);
        fetch_wait   = fetch_min + ($urandom % (fetch_max - fetch_min + 1));
      end else if (to_store.restart) begin
        stage_q.delete();
        next_fetch = int'(to_store.first_index);
        fetch_wait = fetch_min + ($urandom % (fetch_max - fetch_min + 1));
      end else if (to_store.stop) begin
        stage_q.delete();
        store_active = 1'b0;
      end else begin
        if (to_store.release_stage) begin
          if (stage_q.size() == 0) fail("release with no stage");
          else void'(stage_q.pop_front());
        end
        if (store_active && stage_q.size() < 2 && next_fetch <= last_fetch) begin
          if (fetch_wait > 0) fetch_wait--;
          else begin
            stage_q.push_back(next_fetch);
            push_stream(next_fetch);
            next_fetch++;
            fetch_wait = fetch_min + ($urandom % (fetch_max - fetch_min + 1));
          end
        end
      end
      store.head_valid <= (stage_q.size() > 0);
      if (stage_q.size() > 0) begin
        head_index              <= 4'(stage_q[0]);
        store.head.capture      <= rec_cap[stage_q[0]];
        store.head.tp_word      <= rec_tp[stage_q[0]];
        store.head.low_toggle   <= rec_toggle[stage_q[0]];
        store.head.det_patterns <= rec_d[stage_q[0]];
        store.head.channels     <= rec_c[stage_q[0]];
      end else begin
        head_index <= '0;
        store.head <= '0;
      end
    end
  end

  // Stream model: reader, four-word buffer and unpacker
  // The words of a top-up interval's stream are read once its record is
  // staged, each after a random delay. The unpacker takes the head word when
  // it holds none, leaves a word after its last slice or at the last slot,
  // and keeps a last word that runs out. Its ready promises the bits of the
  // next decided slot with one slice still in the pipeline: two slices, or one
  // and a further word of the same stream, or one of the last word.
  typedef struct {
    int interval;
    bit last;
  } stream_word_t;

  stream_word_t stream_read_q     [$];
  stream_word_t stream_buffer_q   [$];
  int           stream_delay_left;
  bit           held;
  int           held_left;
  bit           held_last;
  int           stream_steps;
  int           stream_flushes;
  int           stream_waits;
  int           stream_not_ready;

  function automatic int stream_words(input int interval);
    int bits;
    bits = int'(rec_d[interval]) * run_l * int'(rec_c[interval]);
    return (bits + 63) / 64;
  endfunction

  function automatic void push_stream(input int interval);
    stream_word_t word;
    if (run_mfg || rec_d[interval] == '0) return;
    for (int n = 0; n < stream_words(interval); n++) begin
      word.interval = interval;
      word.last     = (n == stream_words(interval) - 1);
      stream_read_q.push_back(word);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_read_q.delete();
      stream_buffer_q.delete();
      stream_delay_left = 0;
      held              = 1'b0;
      held_left         = 0;
      held_last         = 1'b0;
      from_decomp <= '0;
    end else begin
      if (to_decomp_ctrl.flush) begin
        stream_read_q.delete();
        stream_buffer_q.delete();
        held = 1'b0;
        stream_flushes++;
      end else begin
        if (to_decomp_ctrl.stream_step) begin
          stream_steps++;
          if (!held || held_left == 0) fail("stream step without stream bits");
          else begin
            held_left--;
            if (to_decomp_ctrl.stream_last) held = 1'b0;
            else if (held_left == 0 && !held_last) held = 1'b0;
          end
        end else if (!held && stream_buffer_q.size() > 0) begin
          stream_word_t word;
          word      = stream_buffer_q.pop_front();
          held      = 1'b1;
          held_last = word.last;
          held_left = 64 / int'(rec_c[word.interval]);
        end
        if (stream_buffer_q.size() < 4 && stream_read_q.size() > 0) begin
          if (stream_delay_left > 0) stream_delay_left--;
          else begin
            stream_buffer_q.push_back(stream_read_q.pop_front());
            stream_delay_left = stream_delay_min
                + ($urandom % (stream_delay_max - stream_delay_min + 1));
          end
        end
      end
      from_decomp.ready <= held && (held_left >= 2 || (held_left == 1
          && (held_last || stream_buffer_q.size() > 0)));
      if (!from_decomp.ready) stream_not_ready++;
    end
  end

  // Isolation model with droop pauses
  int entry_count, exit_count, pause_left;
  isol_occ_t isol_to_occ;
  occ_isol_t occ_to_isol;
  bit        took_over;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      isol        <= '0;
      isol_to_occ <= '0;
      took_over   = 1'b0;
      entry_count = 0;
      exit_count  = 0;
      pause_left  = 0;
    end else begin
      if (!to_isol.entry) begin
        isol <= '0;
        entry_count = 0;
        exit_count  = 0;
        took_over   = 1'b0;
      end else begin
        entry_count++;
        if (entry_deny && entry_count == entry_delay) isol.cancelled <= 1'b1;
        if (!entry_deny && entry_count == entry_delay && !to_isol.cancel && !to_isol.exit) begin
          if (REAL_OCC) begin
            isol_to_occ.takeover <= 1'b1;
            took_over = 1'b1;
          end else isol.entry_done <= 1'b1;
        end
        if (isol_to_occ.takeover && occ_to_isol.test_clocks) begin
          isol_to_occ.takeover <= 1'b0;
          if (!to_isol.cancel && !to_isol.exit) isol.entry_done <= 1'b1;
        end
        if ((to_isol.exit || to_isol.cancel) && took_over && !isol_to_occ.takeover) begin
          isol_to_occ.handback <= !occ_to_isol.functional_clocks;
        end
        if ((to_isol.exit || to_isol.cancel) && !isol_to_occ.takeover
            && (!took_over || occ_to_isol.functional_clocks)) begin
          exit_count++;
          if (exit_count == 5) begin
            if (to_isol.exit) isol.exit_done <= 1'b1;
            else isol.cancelled <= 1'b1;
          end
        end
      end
      if (to_isol.windows && !run_mfg && pause_left == 0 && pause_rate > 0
          && ($urandom % 1600) < pause_rate)
        pause_left = 4 + ($urandom % 24);
      if (pause_left > 0) pause_left--;
      isol.pause <= to_isol.windows && (pause_left > 0);
      if (!to_isol.entry) isol.droop_abort <= 1'b0;
      else if (droop_abort_at >= 0 && cyc + 1 >= droop_abort_at && to_isol.windows)
        isol.droop_abort <= 1'b1;
    end
  end

  // OCC model: busy from the capture strobe until the last pulse
  int   busy_left;
  logic occ_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_busy <= 1'b0;
      busy_left = 0;
    end else begin
      if (to_occ.stop || !to_occ.run) busy_left = 0;
      else if (to_occ.capture) begin
        plan_t p;
        p         = plan_capture(to_occ.capture_cfg, run_mfg);
        busy_left = int'(p.last) - (K - 1);
      end else if (busy_left > 0) busy_left--;
      occ_busy <= (busy_left > 0);
    end
  end

  // After edge n the cycle ends at edge n+1, a B edge when n+1 is even
  occ_seq_t occ_real;

  always_comb begin
    if (REAL_OCC) begin
      occ = occ_real;
    end else begin
      occ              = '0;
      occ.capture_busy = occ_busy;
      occ.test_clocks  = 1'b1;
      occ.b_edge       = cyc[0];
    end
  end


  // Guard model
  int pending_retry_at;
  int capture_exit_delay;
  int capture_exit_at;
  int retry_interval_value;
  int stop_at;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard <= '0;
    end else begin
      guard.retry <= 1'b0;
      guard.stop  <= 1'b0;
      if (pending_retry_at >= 0 && cyc + 1 == pending_retry_at) begin
        guard.retry          <= 1'b1;
        guard.retry_diag     <= retry_diag_mode;
        guard.retry_interval <= 4'(retry_interval_value);
      end
      if (stop_at >= 0 && cyc + 1 == stop_at) guard.stop <= 1'b1;
      // An abort placed inside a capture train, between its pulses
      if (capture_exit_delay < 0) capture_exit_at = -1;
      else if (to_occ.capture && capture_exit_at < 0)
        capture_exit_at = cyc + 1 + capture_exit_delay;
      guard.exit_run <= ((exit_at_cycle >= 0 && cyc + 1 >= exit_at_cycle)
          || (capture_exit_at >= 0 && cyc + 1 >= capture_exit_at)) && status.run_active;
      guard.qch_timeout <= qch_timeout_mode && exit_at_cycle >= 0 && cyc + 1 >= exit_at_cycle
          && status.run_active;
    end
  end

  // Manufacturing mode capture setting per interval
  cfg_len_t cfg_len;

  always_comb begin
    cfg         = '0;
    cfg.len     = cfg_len;
    cfg.capture = mfg_cap[status.interval];
  end

  // Reference and monitor
  bit hist_intent [HIST];
  bit hist_pause  [HIST];
  bit hist_head   [HIST];
  bit hist_uwait  [HIST];
  bit hist_shift  [HIST];
  bit hist_sample [HIST];
  bit hist_unready[HIST];
  int ring_id, ring_index, chain_id, chain_index;
  bit stream_pending;
  bit chain_injected;
  int run_flushes;
  int det_shifts;
  int stream_wait_pauses;
  int stream_reseed_pauses;

  // Expected position: window ref_w of the current segment, shift ref_k
  int ref_w, ref_k, seg_start;
  bit ref_active, ref_done;
  int prev_shift, reseed_edge;
  bit after_capture, first_shift_of_run;
  plan_t window_plan;
  int    capture_seen_at;
  int    expect_step     [$];
  int exit_seen_at, stop_seen_at, retry_seen_at, retry_take;
  int commits, releases, reseeds, flush_done_count, retry_starts, restarts;
  int d_checked, d_max;
  bit                           commit_open;
  int                           capture_check_at;
  int                           capture_s;
  plan_t                        capture_plan;
  int                           run_shifts;
  int                           record_waits;
  int                           ready_waits;
  int                           clears;
  int                           syncs;
  int                           warmups;
  int                           last_sync_edge;
  int                           last_warmup_edge;
  logic  [NUM_CHAIN_GROUPS-1:0] expect_hold      [$];
  bit                           retry_diag_seen;
  bit                           diag_env;
  int                           diag_take;
  int                           diag_tags;
  int                           hold_steps;

  function automatic cap_cfg_t cap_of_window(input int w);
    return run_mfg ? mfg_cap[w/run_p] : rec_cap[w/run_p];
  endfunction

  // Deterministic slots from the specification: slot s = p*L + k of an
  // interval with D > 0 is deterministic when p < D, and its slice is
  // injected by the ring step that loads its shift
  function automatic bit slot_deterministic(input int w, input int k);
    if (run_mfg || w >= run_i * run_p) return 1'b0;
    return (w % run_p) < int'(rec_d[w/run_p]);
  endfunction

  // A decision needs stream bits for the next slot, and at an interval's
  // first slot for that slot too
  function automatic bit slot_needs_stream(input int w, input int k);
    bit next;
    if (k + 1 < run_l) next = slot_deterministic(w, k + 1);
    else next = ((w + 1) % run_p != 0) && slot_deterministic(w + 1, 0);
    return next || (k == 0 && (w % run_p) == 0 && slot_deterministic(w, 0));
  endfunction

  function automatic bit justified(input int boundary, input bit load_window, input bit first_slot);
    int b;
    b = (boundary - 4) % HIST;
    if (b < 0) return 1'b1;
    return hist_pause[b] || (load_window && !hist_head[b]) || (first_slot && hist_uwait[b])
        || (slot_needs_stream(
        ref_w, ref_k
    ) && hist_unready[b]) || retry_seen_at >= 0 || stop_seen_at >= 0;
  endfunction

  // Test-point word of run pattern w; the flush window keeps the last one
  function automatic logic [TP_GROUPS-1:0] tp_word_of(input int w);
    int interval;
    interval = w / run_p;
    if (interval >= run_i) interval = run_i - 1;
    return run_mfg ? tp_mfg : rec_tp[interval];
  endfunction

  // Low-toggle groups of run pattern w, from the selector rule
  function automatic logic [NUM_CHAIN_GROUPS-1:0] toggle_groups(input int w);
    logic [                 7:0] sel;
    logic [NUM_CHAIN_GROUPS-1:0] groups;
    int                          n;
    sel = 8'h80 | 8'(w / run_p);
    for (int p = 0; p < w % run_p; p++) sel = {sel[6:0], 1'b0} ^ (sel[7] ? 8'h1D : 8'h00);
    n      = int'(rec_toggle[w/run_p]);
    groups = '0;
    for (int k = 0; k < n; k++) groups[(int'(sel[2:0])+k)%8] = 1'b1;
    return groups;
  endfunction

  function automatic void apply_retry();
    seg_start        = retry_take * run_p;
    ref_w            = seg_start;
    ref_k            = 0;
    ref_done         = 1'b0;
    retry_seen_at    = -1;
    after_capture    = 1'b0;
    prev_shift       = -100;
    flush_done_count = 0;
    diag_env         = retry_diag_seen;
    diag_take        = retry_take;
  endfunction

  task automatic reset_reference();
    tp_shift_expect.delete();
    tp_pulse_expect.delete();
    tp_commit_edge.delete();
    ref_w              = 0;
    ref_k              = 0;
    seg_start          = 0;
    ref_active         = 1'b1;
    ref_done           = 1'b0;
    prev_shift         = -100;
    after_capture      = 1'b0;
    first_shift_of_run = 1'b1;
    expect_step.delete();
    exit_seen_at     = -1;
    stop_seen_at     = -1;
    retry_seen_at    = -1;
    retry_take       = -1;
    commits          = 0;
    releases         = 0;
    reseeds          = 0;
    flush_done_count = 0;
    retry_starts     = 0;
    restarts         = 0;
    commit_open      = 1'b0;
    capture_check_at = -1;
    capture_seen_at  = -1;
    run_shifts       = 0;
    reseed_edge      = -100;
    clears           = 0;
    syncs            = 0;
    warmups          = 0;
    last_sync_edge   = -100;
    last_warmup_edge = -100;
    expect_hold.delete();
    retry_diag_seen = 1'b0;
    diag_env        = 1'b0;
    diag_take       = -1;
    stream_pending  = 1'b0;
    chain_injected  = 1'b0;
    run_flushes     = 0;
  endtask

  always @(posedge clk) begin
    int e_now;
    e_now = cyc + 1;
    // The history is cleared through a reset, so a check after it never
    // reads an entry from a run before it
    if (!rst_n) begin
      hist_intent[e_now%HIST]  = 1'b0;
      hist_pause[e_now%HIST]   = 1'b0;
      hist_head[e_now%HIST]    = 1'b0;
      hist_uwait[e_now%HIST]   = 1'b0;
      hist_unready[e_now%HIST] = 1'b0;
      hist_shift[e_now%HIST]   = 1'b0;
      hist_sample[e_now%HIST]  = 1'b0;
    end
    if (rst_n) begin
      hist_intent[e_now%HIST]  = to_isol.scan_en;
      hist_pause[e_now%HIST]   = isol.pause;
      hist_head[e_now%HIST]    = store.head_valid;
      hist_uwait[e_now%HIST]   = to_store.unload_next.valid && !store.unload_ready;
      hist_unready[e_now%HIST] = !from_decomp.ready;
      hist_shift[e_now%HIST]   = to_occ.shift;
      hist_sample[e_now%HIST]  = to_decomp;

      // Guard requests as seen by the sequencer
      if ((guard.exit_run || isol.droop_abort) && exit_seen_at < 0 && ref_active
          && status.run_active)
        exit_seen_at = e_now;
      if (guard.stop && stop_seen_at < 0) stop_seen_at = e_now;
      // A manufacturing run drops a retry order
      if (guard.retry && !run_mfg) begin
        retry_seen_at   = e_now;
        retry_take      = int'(guard.retry_interval);
        retry_diag_seen = guard.retry_diag;
      end

      // The exit follows an exit request within four cycles
      if (exit_seen_at >= 0 && e_now == exit_seen_at + 4 && to_isol.entry && !to_isol.exit
          && !to_isol.cancel && !isol.exit_done && !isol.cancelled)
        fail("exit later than four cycles after exit_run");
      if (to_guard.record_wait) begin
        record_waits++;
        if (store.head_valid) ready_waits++;
        if (to_occ.shift || to_prpg.reseed) fail("slot strobes while waiting for a record");
      end

      // Strobes never meet
      if (int'(to_prpg.reseed) + int'(to_prpg.step) + int'(to_prpg.clear) > 1)
        fail("prpg strobes together");
      if (to_unload.sample != to_occ.shift) fail("sample and shift strobes differ");
      if (to_isol.exit && to_isol.cancel) fail("exit and cancel together");

      // Manufacturing mode: one clear, then sync slots without a step or a
      // sample, then warm-up slots that step and sample without a shift
      if (to_prpg.clear) begin
        clears++;
        if (!run_mfg) fail("ring clear in BIST mode");
        if (clears > 1) fail("second ring clear");
        if (syncs != 0 || warmups != 0 || run_shifts != 0) fail("ring clear after the first slot");
        ring_id    = -1;
        ring_index = 0;
      end
      if (to_decomp && !run_mfg) fail("decompressor sample in BIST mode");
      if (hist_sample[(e_now-1)%HIST] && !hist_shift[(e_now-3)%HIST]
          && !(to_prpg.step && run_shifts == 0) && exit_seen_at < 0 && stop_seen_at < 0)
        fail("decompressor sample outside a warm-up or shift slot");
      if (run_mfg && hist_shift[(e_now-2)%HIST] && !to_decomp && exit_seen_at < 0
          && stop_seen_at < 0)
        fail("shift slot without a decompressor sample");
      if (to_prpg.hold_groups != '0 && !to_prpg.step) fail("hold groups without a step");
      if (to_tester.sync) begin
        if (!run_mfg) fail("sync framing in BIST mode");
        if (to_prpg.step) fail("sync slot with a ring step");
        if (hist_sample[(e_now-1)%HIST]) fail("sync slot with a decompressor sample");
        if (run_shifts != 0 || warmups != 0) fail("sync slot after the warm-up began");
        if (syncs >= SYNC_SLOTS) fail("more than SYNC_SLOTS sync slots");
        if (to_tester.odd != syncs[0]) fail("sync odd flag wrong");
        if (syncs > 0 && e_now != last_sync_edge + 4) fail("sync slots not on the grid");
        syncs++;
        last_sync_edge = e_now;
      end
      if (run_mfg && to_prpg.step && run_shifts == 0) begin
        if (syncs != SYNC_SLOTS) fail($sformatf("warm-up step after %0d sync slots", syncs));
        if (!hist_sample[(e_now-1)%HIST]) fail("warm-up step without a sample");
        if (warmups == 0 && e_now != last_sync_edge + 4)
          fail("first warm-up slot not in the slot after the sync slots");
        if (warmups > 0 && e_now != last_warmup_edge + 4) fail("warm-up slots not on the grid");
        warmups++;
        last_warmup_edge = e_now;
      end
      if (run_mfg && to_guard.retry_start) fail("retry started in manufacturing mode");

      // Ring model
      if (to_prpg.reseed) begin
        if (run_mfg) fail("reseed in manufacturing mode");
        if (retry_seen_at >= 0 && e_now > retry_seen_at + 1) apply_retry();
        ring_id     = int'(head_index);
        ring_index  = 0;
        reseed_edge = e_now;
        reseeds++;
        if (!store.head_valid) fail("reseed without a record");
        if (to_guard.load_commit !== 1'b1) fail("reseed without load_commit");
        if (ref_k != 0 || (ref_w % run_p) != 0 || ref_w >= run_i * run_p)
          fail($sformatf("reseed outside an interval start w=%0d k=%0d", ref_w, ref_k));
        else if (int'(head_index) != ref_w / run_p)
          fail($sformatf("reseed with record %0d for window %0d", head_index, ref_w));
        if (commit_open) fail("reseed before the previous shadow load");
        commit_open = 1'b1;
      end
      if (to_prpg.step) begin
        chain_injected = stream_pending;
        stream_pending = 1'b0;
        // A decompressor step loads the chains from the stepped ring
        if (run_mfg) begin
          ring_index++;
          chain_id    = ring_id;
          chain_index = ring_index;
        end else begin
          chain_id    = ring_id;
          chain_index = ring_index;
          ring_index++;
        end
        if (run_mfg && run_shifts == 0) begin
          if (to_prpg.hold_groups != '0) fail("hold in a warm-up step");
        end else if (expect_step.size() > 0 && expect_step[0] == e_now) begin
          void'(expect_step.pop_front());
          if (to_prpg.hold_groups != expect_hold[0])
            fail($sformatf("hold groups %b, expected %b", to_prpg.hold_groups, expect_hold[0]));
          if (expect_hold[0] != '0) hold_steps++;
          void'(expect_hold.pop_front());
        end else if (e_now == reseed_edge + 1) begin
          if (to_prpg.hold_groups != '0) fail("hold in the step after a reseed");
        end else if (exit_seen_at < 0 && stop_seen_at < 0) fail("unexpected ring step");
        if (e_now == prev_shift || e_now == prev_shift + 1 || e_now == prev_shift - 1)
          fail("ring step next to a shift edge");
      end
      if (expect_step.size() > 0 && expect_step[0] < e_now) begin
        if (exit_seen_at < 0 && stop_seen_at < 0) fail("missing ring step");
        void'(expect_step.pop_front());
        void'(expect_hold.pop_front());
      end

      // Stream steps: one cycle before the ring step that loads the slot's
      // shift, on C channels, the last one marked
      if (stream_pending && exit_seen_at < 0 && stop_seen_at < 0)
        fail("stream step without a ring step after it");
      stream_pending = 1'b0;
      if (to_decomp_ctrl.stream_step) begin
        int slots;
        stream_pending = 1'b1;
        if (run_mfg) fail("stream step in manufacturing mode");
        else if (ring_id < 0 || rec_d[ring_id] == '0)
          fail("stream step in a pseudo-random interval");
        else begin
          slots = int'(rec_d[ring_id]) * run_l;
          if (to_decomp_ctrl.channels != rec_c[ring_id])
            fail($sformatf("channels %0d, expected %0d", to_decomp_ctrl.channels, rec_c[ring_id]));
          if (ring_index >= slots)
            fail($sformatf("stream step for slot %0d of %0d", ring_index, slots));
          if (to_decomp_ctrl.stream_last != (ring_index == slots - 1))
            fail($sformatf(
                 "stream_last %b at slot %0d of %0d", to_decomp_ctrl.stream_last, ring_index, slots
                 ));
        end
      end
      if (to_decomp_ctrl.stream_last && !to_decomp_ctrl.stream_step)
        fail("stream_last without a stream step");

      // Flush with every start, restart and exit
      if (!run_mfg && to_decomp_ctrl.flush != (to_store.start || to_store.restart || to_store.stop))
        fail("stream flush away from a start, restart or stop");
      if (to_decomp_ctrl.flush) run_flushes++;
      if (to_guard.stream_wait) begin
        stream_waits++;
        if (to_occ.shift) fail("shift strobe in a stream wait");
        if (isol.pause) stream_wait_pauses++;
      end
      if (u_seq.decide_hold && u_seq.window_load && u_seq.stream_first) stream_reseed_pauses++;

      // Shadow loads
      if (to_xmask.commit) begin
        commits++;
        if (!commit_open) fail("shadow load without a reseed");
        if (run_mfg) commit_open = 1'b0;
        if (to_guard.pending_load !== 1'b1) fail("commit without pending_load");
        if (ref_k != 0) fail("shadow load inside a window");
        if (!run_mfg && int'(head_index) != ring_id)
          fail("shadow load while another record is the head");
      end
      if (run_mfg && (to_store.restart || to_store.release_stage || to_guard.load_commit))
        fail("store or record event in manufacturing mode");
      if (to_store.release_stage) begin
        releases++;
        if (releases != commits || !commit_open) fail("release_stage out of order");
        commit_open = 1'b0;
      end
      if (to_store.restart) begin
        restarts++;
        commit_open = 1'b0;
        if (retry_seen_at < 0) fail("store restart without a retry");
        else if (int'(to_store.first_index) != retry_take) fail("restart index wrong");
      end
      if (to_guard.retry_start) retry_starts++;
      if (to_guard.flush_done) begin
        flush_done_count++;
        if (!(ref_done && ref_k == 0)) fail("flush_done before the flush window ended");
      end

      // Capture strobe sits K-1 edges after the last shift edge
      if (to_occ.capture) begin
        capture_seen_at = e_now;
        if (e_now != prev_shift + K - 1)
          fail($sformatf("capture strobe at s+%0d", e_now - prev_shift));
        if (to_occ.capture_cfg != cap_of_window(ref_w - 1)) fail("capture setting wrong");
        if (exit_seen_at < 0 && stop_seen_at < 0) begin
          plan_t p;
          p = plan_capture(to_occ.capture_cfg, run_mfg);
          for (int t = 0; t < 32; t++)
          if (p.a_mask[t] || p.b_mask[t]) tp_pulse_expect[e_now-K+1+t] = tp_word_of(ref_w - 1);
        end
      end

      // Capture window scan enable, checked once it is over
      if (capture_check_at == e_now) begin
        capture_check_at = -1;
        if (exit_seen_at < 0 && stop_seen_at < 0) begin
          for (int t = 1; t <= int'(capture_plan.last); t++)
          if (hist_intent[(capture_s+t)%HIST] != 1'b0) fail("scan_en high inside the capture");
          if (hist_intent[(capture_s+int'(capture_plan.last)+1)%HIST] != 1'b1)
            fail("scan_en did not rise at the last pulse");
          if (hist_intent[capture_s%HIST] != 1'b1) fail("scan_en not high at the last shift");
          for (int t = 0; t < 32; t++)
          if ((capture_plan.a_mask[t] || capture_plan.b_mask[t])
                && hist_intent[(capture_s+t-K)%HIST] != 1'b0)
            fail("capture pulse sees scan_en high");
          if (capture_seen_at != capture_s + K - 1) fail("no capture strobe");
        end
      end

      // Shift strobe: the shift edge is the next edge
      if (to_occ.shift) begin
        int e;
        e = e_now + 1;
        run_shifts++;
        if (e % 2 != 0) fail("shift edge is not a B edge");
        if (exit_seen_at >= 0 && e_now > exit_seen_at) fail("shift after exit_run");
        if (stop_seen_at >= 0 && e_now > stop_seen_at + 3) fail("shift after stop");
        if (hist_intent[(e-K)%HIST] != 1'b1) fail("shift sees scan_en low");
        if (first_shift_of_run && hist_intent[(e-K-1)%HIST] != 1'b1)
          fail("first shift without a settling edge");
        if (hist_pause[(e-4)%HIST]) fail("shift decided during a pause");
        if (run_mfg && first_shift_of_run) begin
          if (syncs != SYNC_SLOTS) fail($sformatf("%0d sync slots", syncs));
          if (warmups != WARMUP_SLOTS) fail($sformatf("%0d warm-up slots", warmups));
          if (e != last_warmup_edge + 2) fail("first shift not in the slot after the warm-up");
          if (clears != 1) fail("no ring clear before the warm-up");
        end

        // A retry replays from a reseed, which must come first
        if (retry_seen_at >= 0 && e_now > retry_seen_at + 3) begin
          fail("shift after a retry without a reseed");
          apply_retry();
        end

        if (ref_done) fail("shift after the flush window");
        else begin
          win_tag_t exp_tag;
          int       uw;
          if (exit_seen_at < 0) begin
            tp_shift_expect[e_now+1] = tp_word_of(ref_w);
            if (ref_k == 0 && ref_w % run_p == 0 && ref_w < run_i * run_p)
              tp_commit_edge[e_now] = 1'b1;
          end
          uw = ref_w - 1;
          exp_tag.unload_valid = (ref_w != seg_start);
          exp_tag.interval = (ref_w != seg_start) ? 4'(uw / run_p) : to_unload.tag.interval;
          exp_tag.pattern = (ref_w != seg_start) ? 8'(uw % run_p) : to_unload.tag.pattern;
          exp_tag.pattern_first = (ref_w != seg_start) ? (uw % run_p == 0)
              : to_unload.tag.pattern_first;
          exp_tag.pattern_last = (ref_w != seg_start) ? (uw % run_p == run_p - 1)
              : to_unload.tag.pattern_last;
          if (ref_w < run_i * run_p && chain_injected != slot_deterministic(ref_w, ref_k))
            fail($sformatf("shift w=%0d k=%0d injected %b", ref_w, ref_k, chain_injected));
          if (chain_injected) det_shifts++;
          exp_tag.slot_first = (ref_k == 0);
          exp_tag.slot_last  = (ref_k == run_l - 1);
          exp_tag.diag       = diag_env && (ref_w > seg_start) && (ref_w <= seg_start + run_p);
          if (exp_tag.diag) diag_tags++;
          if (to_unload.tag != exp_tag)
            fail($sformatf("tag %p, expected %p (w=%0d k=%0d)", to_unload.tag, exp_tag, ref_w, ref_k
                 ));

          // Next unload and the store's diag flag, set at the window's decision
          if (ref_k == 0) begin
            unload_next_t exp_next;
            bit           exp_diag;
            if (!run_mfg && hist_uwait[(e-4)%HIST])
              fail("window decided while its overrides were not staged");
            exp_next.valid    = (ref_w < run_i * run_p);
            exp_next.interval = 4'(ref_w / run_p);
            exp_next.pattern  = 8'(ref_w % run_p);
            if (to_store.unload_next.valid != exp_next.valid
                || (exp_next.valid && to_store.unload_next != exp_next))
              fail($sformatf("unload_next %p, expected %p", to_store.unload_next, exp_next));
            exp_diag = diag_env && (ref_w >= seg_start) && (ref_w < seg_start + run_p);
            if (to_store.diag != exp_diag)
              fail($sformatf("store diag %b in window %0d", to_store.diag, ref_w));
            if (run_mfg && ref_w % run_p == 0 && ref_w < run_i * run_p) commit_open = 1'b1;
          end

          // Data schedule: pattern n of interval i shifts ring states n*L+k,
          // and in manufacturing mode the ring runs on from the warm-up
          if (run_mfg && ref_w < run_i * run_p) begin
            if (chain_id != -1 || chain_index != WARMUP_SLOTS + ref_w * run_l + ref_k)
              fail($sformatf(
                   "manufacturing chain data %0d/%0d, expected step %0d",
                   chain_id,
                   chain_index,
                   WARMUP_SLOTS + ref_w * run_l + ref_k
                   ));
          end else if (ref_w < run_i * run_p) begin
            if (chain_id != ref_w / run_p || chain_index != (ref_w % run_p) * run_l + ref_k)
              fail($sformatf(
                   "chain data %0d/%0d, expected %0d/%0d",
                   chain_id,
                   chain_index,
                   ref_w / run_p,
                   (ref_w % run_p) * run_l + ref_k
                   ));
          end

          // Slot grid
          if (!run_mfg && ref_k == 0 && ref_w % run_p == 0 && ref_w < run_i * run_p) begin
            if (reseed_edge != e - 3) fail("reseed not three edges before the window");
            if (!hist_head[(e-4)%HIST]) fail("window started without a record");
          end
          if (ref_k > 0) begin
            if ((e - prev_shift) % 4 != 0 || e - prev_shift < 4) fail("shift off the slot grid");
            for (int b = prev_shift + 4; b < e; b += 4)
            if (!justified(b, 1'b0, 1'b0)) fail("slot skipped without a pause");
          end else if (after_capture) begin
            int d;
            d = e - prev_shift;
            if (d < int'(window_plan.next) || (d - int'(window_plan.next)) % 4 != 0)
              fail($sformatf("capture window d=%0d, spec %0d", d, window_plan.next));
            for (int b = prev_shift + int'(window_plan.next); b < e; b += 4)
            if (!justified(b, (ref_w % run_p) == 0 && ref_w < run_i * run_p, 1'b1))
              fail("first shift delayed without a reason");
            if (d == int'(window_plan.next)) begin
              d_checked++;
              if (d > d_max) d_max = d;
            end
            if (window_plan.next > 20) fail("spec d above 20");
            if (run_mfg && d % 4 != 0) fail("manufacturing d not a multiple of 4");
          end

          expect_step.push_back(e + 2);
          expect_hold.push_back(
              (!run_mfg && ref_k < run_l - 1 && ref_w < run_i * run_p) ? toggle_groups(ref_w) : '0);
          prev_shift         = e;
          first_shift_of_run = 1'b0;
          after_capture      = 1'b0;
          ref_k++;
          if (ref_k == run_l) begin
            ref_k = 0;
            if (ref_w == run_i * run_p) ref_done = 1'b1;
            else begin
              after_capture    = 1'b1;
              window_plan      = plan_capture(cap_of_window(ref_w), run_mfg);
              capture_plan     = window_plan;
              capture_s        = e;
              capture_check_at = e + int'(window_plan.last) + 3;
              ref_w++;
            end
          end
        end
      end
    end
  end

  // Test-point word monitor
  // The word must be in force at every shift edge and capture pulse of its
  // interval's windows, may change only one edge before an interval's first
  // shift edge with the scan_en port high on both sides, never at or between
  // the pulses of a capture train, and is zero outside the windows, in the
  // exit and once the safe state is forced.
  logic [TP_GROUPS-1:0] tp_shift_expect    [int];
  logic [TP_GROUPS-1:0] tp_pulse_expect    [int];
  bit                   tp_commit_edge     [int];
  logic [TP_GROUPS-1:0] tp_last;
  bit                   tp_intent_1;
  bit                   tp_intent_2;
  bit                   tp_force_1;
  bit                   tp_forced;
  bit                   tp_shift_seen;
  int                   tp_train_lo;
  int                   tp_train_hi;
  int                   tp_commits;
  int                   tp_nonzero_commits;
  int                   tp_exit_clears;
  int                   tp_train_exits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_last       = '0;
      tp_intent_1   = 1'b0;
      tp_intent_2   = 1'b0;
      tp_force_1    = 1'b0;
      tp_forced     = 1'b0;
      tp_shift_seen = 1'b0;
      tp_train_lo   = -100;
      tp_train_hi   = -100;
    end else begin
      int e_now;
      int x;
      bit changed;
      bit commit_ok;
      bit in_train;
      e_now     = cyc + 1;
      x         = e_now - 1;
      changed   = (tp_en != tp_last);
      commit_ok = tp_commit_edge.exists(x);
      in_train  = (x >= tp_train_lo) && (x <= tp_train_hi);
      if (force_safe.force_safe) tp_forced = 1'b1;

      if (status.tp_applied != tp_en) fail("TP_APPLIED differs from tp_en");
      if (tp_force_1 && tp_en != '0) fail("tp_en not zero in the safe state");

      // Changes
      if (changed && !tp_force_1) begin
        if (commit_ok) begin
          if (!(tp_intent_1 && tp_intent_2)) fail("tp_en changed with the scan_en port low");
        end else if (tp_en != '0) begin
          fail("tp_en changed away from an interval's first shift");
        end else if (status.run_active && !to_isol.exit && !to_isol.cancel) begin
          fail("tp_en cleared before the exit");
        end else begin
          tp_exit_clears++;
          if (tp_train_hi >= x - 3 && tp_train_hi < x) tp_train_exits++;
        end
        if (in_train) fail($sformatf("tp_en changed at edge %0d inside a capture train", x));
      end

      // Commit strobe to the guard
      if (!tp_forced) begin
        if (to_guard.tp_commit && !commit_ok) fail("tp_commit away from an interval's first shift");
        if (commit_ok && !to_guard.tp_commit && exit_seen_at < 0)
          fail("no tp_commit at an interval's first shift");
        if (to_guard.tp_commit) begin
          tp_commits++;
          if (tp_en != '0) tp_nonzero_commits++;
        end
      end

      // Word in force at the shift edges and capture pulses
      if (tp_shift_expect.exists(e_now)) begin
        if (!tp_forced && tp_en != tp_shift_expect[e_now])
          fail($sformatf("tp_en %h at a shift edge, expected %h", tp_en, tp_shift_expect[e_now]));
        tp_shift_expect.delete(e_now);
      end
      if (tp_pulse_expect.exists(e_now)) begin
        if (!tp_forced && e_now <= tp_train_hi && tp_en != tp_pulse_expect[e_now])
          fail($sformatf("tp_en %h at a capture pulse, expected %h", tp_en, tp_pulse_expect[e_now]
               ));
        tp_pulse_expect.delete(e_now);
      end
      if (commit_ok) tp_commit_edge.delete(x);

      // Zero outside the windows and before the run's first shift
      if (!status.run_active || to_isol.exit || to_isol.cancel || !tp_shift_seen) begin
        if (tp_en != '0) fail("tp_en not zero outside the windows");
      end
      if (!status.run_active) tp_shift_seen = 1'b0;
      else if (to_occ.shift) tp_shift_seen = 1'b1;

      // Capture train as the clock controller places it, cut by a stop
      if (to_occ.capture) begin
        plan_t p;
        int    first;
        p     = plan_capture(to_occ.capture_cfg, run_mfg);
        first = -1;
        for (int t = 31; t >= 0; t--) if (p.a_mask[t] || p.b_mask[t]) first = t;
        tp_train_lo = e_now - K + 1 + first;
        tp_train_hi = e_now - K + 1 + int'(p.last);
      end else if ((to_occ.stop || !to_occ.run) && tp_train_hi > e_now) begin
        tp_train_hi = e_now;
      end

      tp_last     = tp_en;
      tp_intent_2 = tp_intent_1;
      tp_intent_1 = to_isol.scan_en;
      tp_force_1  = force_safe.force_safe;
    end
  end

  // Reset values
  task automatic check_reset_values();
    if (to_isol.entry || to_isol.scan_en || to_isol.exit || to_isol.cancel || to_occ.shift
        || to_occ.capture || to_prpg.step || to_prpg.reseed || to_unload.sample
        || to_store.start || status.run_active || state != SEQ_IDLE)
      fail("outputs not at reset values");
  endtask

  // One run from start to idle
  task automatic start_run();
    cmd       <= '0;
    cmd.start <= 1'b1;
    @(posedge clk);
    cmd.start <= 1'b0;
  endtask

  task automatic wait_idle(input int limit);
    int n;
    n = 0;
    @(posedge clk);
    while (status.run_active && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (status.run_active) fail("run did not end");
  endtask

  task automatic set_run(input int i_count, input int p_count, input int l_len, input bit mfg);
    run_i   = i_count;
    run_p   = p_count;
    run_l   = l_len;
    run_mfg = mfg;
    cfg_len.interval_last <= 4'(i_count - 1);
    cfg_len.pattern_last  <= 8'(p_count - 1);
    cfg_len.shift_len     <= 8'(l_len);
    cfg_len.mode          <= mfg ? MODE_MFG : MODE_BIST;
  endtask

  task automatic clear_scenario();
    retry_on_interval  = -1;
    pending_retry_at   = -1;
    stop_at            = -1;
    exit_at_cycle      = -1;
    qch_timeout_mode   = 1'b0;
    entry_deny         = 1'b0;
    entry_delay        = 3 + ($urandom % 6);
    retry_done         = 1'b0;
    capture_exit_delay = -1;
    retry_diag_mode    = 1'b0;
    droop_abort_at     = -1;
  endtask

  task automatic clear_topup();
    for (int i = 0; i < 16; i++) begin
      rec_d[i] = '0;
      rec_c[i] = '0;
    end
  endtask

  task automatic set_topup(input int interval, input int patterns, input int channels);
    rec_d[interval] = TOPUP_D_W'(patterns);
    rec_c[interval] = TOPUP_C_W'(channels);
  endtask

  task automatic normal_run(input int i_count, input int p_count, input int l_len, input bit mfg,
                            input string name);
    int limit;
    set_run(i_count, p_count, l_len, mfg);
    @(posedge clk);
    reset_reference();
    start_run();
    limit = (i_count * p_count + 2) * (l_len * 4 + 24) * 12 + 2000;
    wait_idle(limit);
    if (!ref_done) fail({name, ": flush window not reached"});
    if (flush_done_count != 1) fail({name, ": flush_done count"});
    if (run_mfg) begin
      if (commits != i_count || releases != 0 || reseeds != 0 || clears != 1)
        fail({name, ": manufacturing run with record events"});
    end else if (commits != reseeds || releases != reseeds || clears != 0) begin
      fail({name, ": shadow loads do not match"});
    end
    if (run_flushes != 2 + restarts)
      fail($sformatf("%s: %0d stream flushes, expected %0d", name, run_flushes, 2 + restarts));
    check_reset_values_idle();
  endtask

  task automatic check_reset_values_idle();
    if (to_isol.entry || to_isol.scan_en || state != SEQ_IDLE) fail("not idle after the run");
  endtask

  // Retry on the compare of one interval: the guard answers a few cycles after
  // the sample that carries the interval's last slot
  always @(posedge clk) begin
    if (rst_n && retry_on_interval >= 0 && !retry_done && to_unload.sample
        && to_unload.tag.unload_valid && to_unload.tag.pattern_last && to_unload.tag.slot_last
        && int'(to_unload.tag.interval) == retry_on_interval) begin
      retry_done           <= 1'b1;
      pending_retry_at     <= cyc + 4 + ($urandom % 8);
      retry_interval_value <= retry_on_interval;
    end
  end

  // The real clock controller, checked pulse by pulse against the strobes
  if (REAL_OCC) begin : g_real_occ
    logic        part_clk_a;
    logic        part_clk_b;
    occ_guard_t  occ_events;
    occ_state_e  occ_state;
    guard_isol_t force_none;
    bit          expect_a   [int];
    bit          expect_b   [int];

    assign force_none = '0;

    uvl_occ u_occ (
        .clk             (clk),
        .clk_b           (clk_b),
        .rst_n           (rst_n),
        .rst_b_n         (1'b1),
        .seq_occ_ctrl    (to_occ),
        .isol_occ_ctrl   (isol_to_occ),
        .guard_isol_force(force_none),
        .part_clk_a      (part_clk_a),
        .part_clk_b      (part_clk_b),
        .occ_seq_status  (occ_real),
        .occ_isol_status (occ_to_isol),
        .occ_guard_events(occ_events),
        .occ_guard_state (occ_state)
    );

    always @(posedge clk) begin
      int e_now;
      e_now = cyc + 1;
      if (!rst_n || !status.run_active) begin
        expect_a.delete();
        expect_b.delete();
      end else begin
        if (to_occ.shift) begin
          expect_a[e_now+1] = 1'b1;
          expect_b[e_now+1] = 1'b1;
        end
        if (to_occ.capture) begin
          plan_t p;
          p = plan_capture(to_occ.capture_cfg, run_mfg);
          for (int t = 0; t < 32; t++) begin
            if (p.a_mask[t]) expect_a[e_now-K+1+t] = 1'b1;
            if (p.b_mask[t]) expect_b[e_now-K+1+t] = 1'b1;
          end
        end
        if (exit_seen_at < 0 && stop_seen_at < 0) begin
          if (expect_a.exists(e_now - 2)) fail("expected part_clk_a pulse missing");
          if (expect_b.exists(e_now - 2)) fail("expected part_clk_b pulse missing");
        end
        if (occ_events.phase_error) fail("phase error");
      end
    end

    // The partition sees scan_en K edges late: high at a shift, low at a capture
    always @(posedge part_clk_a) begin
      int t;
      t = cyc + 1;
      if (rst_n && occ_to_isol.test_clocks) begin
        if (!expect_a.exists(t)) fail("unrequested part_clk_a pulse");
        else expect_a.delete(t);
      end
    end

    always @(posedge part_clk_b) begin
      int t;
      t = cyc + 1;
      if (rst_n && occ_to_isol.test_clocks) begin
        if (t % 2 != 0) fail("part_clk_b pulse off a B edge");
        if (!expect_b.exists(t)) fail("unrequested part_clk_b pulse");
        else expect_b.delete(t);
      end
    end
  end else begin : g_model_occ
    assign occ_to_isol = '0;
    assign occ_real    = '0;
  end

  // Test program
  initial begin
    done                 = 1'b0;
    rst_n                = 1'b0;
    cmd                  = '0;
    cfg_len              = '0;
    fetch_min            = 0;
    fetch_max            = 3;
    pause_rate           = 0;
    d_checked            = 0;
    d_max                = 0;
    ready_delay_max      = 0;
    stream_delay_min     = 0;
    stream_delay_max     = 3;
    stream_steps         = 0;
    stream_flushes       = 0;
    stream_waits         = 0;
    stream_not_ready     = 0;
    det_shifts           = 0;
    stream_wait_pauses   = 0;
    stream_reseed_pauses = 0;
    diag_tags            = 0;
    hold_steps           = 0;
    tp_commits           = 0;
    tp_nonzero_commits   = 0;
    tp_exit_clears       = 0;
    tp_train_exits       = 0;
    tp_mfg               = '0;
    force_safe           = '0;
    for (int i = 0; i < 16; i++) begin
      rec_toggle[i] = '0;
      rec_tp[i]     = '0;
      rec_d[i]      = '0;
      rec_c[i]      = '0;
      rec_cap[i]    = cap_cfg_t'(8'(i * 37 + 5));
      if (rec_cap[i].stagger == 3'd7) rec_cap[i].stagger = 3'd6;
      mfg_cap[i] = rec_cap[i];
    end
    clear_scenario();
    void'($urandom(seed + K));

    // Test-point words, each interval's differing from the one before, and
    // one interval with every group off
    for (int i = 0; i < 16; i++) begin
      rec_tp[i] = TP_GROUPS'($urandom);
      if (i > 0 && rec_tp[i] == rec_tp[i-1]) rec_tp[i] = ~rec_tp[i];
    end
    rec_tp[2] = '0;
    tp_mfg    = TP_GROUPS'($urandom) | TP_GROUPS'(1);
    repeat (3) @(posedge clk);

    // Start in the first cycle after reset
    rst_n <= 1'b1;
    set_run(2, 3, 5, 1'b0);
    reset_reference();
    start_run();
    wait_idle(20000);
    if (!ref_done || flush_done_count != 1) fail("first run after reset incomplete");

    if (TestCase inside {"", "base"}) begin
      // Short shapes
      normal_run(3, 1, 1, 1'b0, "P=1 L=1");
      normal_run(1, 1, 1, 1'b0, "I=1 P=1 L=1");
      normal_run(2, 4, 1, 1'b0, "L=1");
      normal_run(3, 1, 6, 1'b0, "P=1");
      normal_run(1, 2, 200, 1'b0, "L=200");

      // Record waits
      fetch_min    = 20;
      fetch_max    = 90;
      record_waits = 0;
      normal_run(4, 2, 3, 1'b0, "record wait");
      if (record_waits == 0) fail("record wait never seen");
      fetch_min  = 0;
      fetch_max  = 3;

      // Droop pauses, including interval boundaries
      pause_rate = 300;
      normal_run(4, 3, 4, 1'b0, "droop");
      normal_run(6, 1, 2, 1'b0, "droop boundary");
      fetch_min = 5;
      fetch_max = 40;
      normal_run(3, 2, 7, 1'b0, "droop record wait");
      fetch_min  = 0;
      fetch_max  = 3;
      pause_rate = 0;

      // Random shapes
      for (int n = 0; n < 6; n++) begin
        pause_rate = ($urandom % 2) * 200;
        fetch_max  = 1 + ($urandom % 30);
        normal_run(1 + $urandom % 4, 1 + $urandom % 4, 1 + $urandom % 9, 1'b0, "random");
      end
      pause_rate = 0;
      fetch_max  = 3;

      // Capture window for every legal setting in both modes
      for (int m = 0; m < 2; m++) begin
        for (int base = 0; base < 256; base += 16) begin
          for (int i = 0; i < 16; i++) begin
            cap_cfg_t c;
            c = cap_cfg_t'(8'(base + i));
            if (c.stagger == 3'd7) c.stagger = 3'd0;
            rec_cap[i] = c;
            mfg_cap[i] = c;
          end
          normal_run(16, 1, 1, m[0], "capture sweep");
        end
      end
      $display("K=%0d: %0d capture windows measured at the spec distance, largest %0d", K,
               d_checked, d_max);
      if (d_max > 20) fail("capture window above 20");

      // Retry of a middle interval and of the last interval
      for (int i = 0; i < 16; i++) rec_cap[i] = cap_cfg_t'(8'(i * 37 + 5) & 8'h7F);
      clear_scenario();
      retry_on_interval = 1;
      normal_run(3, 2, 4, 1'b0, "retry middle");
      if (restarts != 1 || retry_starts != 1) fail("retry middle: no restart");
      clear_scenario();
      retry_on_interval = 2;
      normal_run(3, 2, 3, 1'b0, "retry last");
      if (restarts != 1) fail("retry last: no restart");
      clear_scenario();
      retry_on_interval = 0;
      pause_rate        = 300;
      normal_run(2, 1, 1, 1'b0, "retry P=1 L=1 droop");
      if (restarts != 1) fail("retry P=1: no restart");
      pause_rate = 0;

      // Stop after a failed interval
      clear_scenario();
      set_run(4, 2, 5, 1'b0);
      @(posedge clk);
      reset_reference();
      stop_at = cyc + 200;
      start_run();
      wait_idle(20000);
      if (ref_done || flush_done_count != 0) fail("stop ran to the flush");
      if (stop_seen_at < 0) fail("stop not raised");

      // Exit in each phase of the run
      for (int n = 0; n < 12; n++) begin
        int at;
        clear_scenario();
        set_run(3, 2, 6, 1'b0);
        @(posedge clk);
        reset_reference();
        at               = cyc + 2 + (n < 3 ? n * 3 : 10 + $urandom % 200);
        exit_at_cycle    = at;
        qch_timeout_mode = (n == 1);
        if (n == 2) fetch_min = 200;
        start_run();
        wait_idle(5000);
        fetch_min = 0;
        if (exit_seen_at < 0) fail($sformatf("exit %0d not seen", n));
      end

      // Abort between the launch and capture pulses of a train
      tp_exit_clears = 0;
      for (int n = 0; n < 6; n++) begin
        clear_scenario();
        for (int i = 0; i < 16; i++) rec_cap[i] = cap_cfg_t'(8'h3F);
        set_run(2, 2, 3, 1'b0);
        @(posedge clk);
        reset_reference();
        capture_exit_delay = 1 + n;
        start_run();
        wait_idle(5000);
        capture_exit_delay = -1;
        if (exit_seen_at < 0) fail("abort in a capture train not seen");
        else if (capture_seen_at < 0 || exit_seen_at > capture_seen_at + 8)
          fail("abort not inside the capture train");
      end
      if (tp_exit_clears != 6)
        fail($sformatf("%0d of 6 train aborts cleared a word", tp_exit_clears));

      // Abort at every cycle from a capture strobe to past the train's end,
      // so that one meets the cycle in which the train ends by itself
      for (int n = 0; n < 40; n++) begin
        clear_scenario();
        for (int i = 0; i < 16; i++) rec_cap[i] = cap_cfg_t'((n % 2 == 0) ? 8'h3F : 8'h1B);
        set_run(2, 2, 3, 1'b0);
        @(posedge clk);
        reset_reference();
        capture_exit_delay = n / 2;
        start_run();
        wait_idle(5000);
        capture_exit_delay = -1;
        if (exit_seen_at < 0) fail("abort after a capture strobe not seen");
      end

      // Cancel before entry, and an isol deny
      clear_scenario();
      entry_delay   = 30;
      exit_at_cycle = cyc + 6;
      reset_reference();
      start_run();
      repeat (10) @(posedge clk);
      if (!to_isol.cancel) fail("no cancel before entry_done");
      wait_idle(200);
      clear_scenario();
      entry_delay      = 30;
      exit_at_cycle    = cyc + 6;
      qch_timeout_mode = 1'b1;
      reset_reference();
      start_run();
      repeat (10) @(posedge clk);
      if (!to_isol.exit || to_isol.cancel) fail("no exit on a Q-channel timeout");
      wait_idle(200);
      clear_scenario();
      entry_deny = 1'b1;
      reset_reference();
      start_run();
      wait_idle(200);
      clear_scenario();

      // Manufacturing mode: warm-up, injection and the slot grid
      for (int i = 0; i < 16; i++) begin
        mfg_cap[i] = cap_cfg_t'(8'($urandom));
        if (mfg_cap[i].stagger == 3'd7) mfg_cap[i].stagger = 3'd5;
        rec_toggle[i] = 3'($urandom);
      end
      clear_scenario();
      normal_run(2, 3, 5, 1'b1, "mfg");
      normal_run(1, 1, 1, 1'b1, "mfg I=1 P=1 L=1");
      normal_run(3, 2, 1, 1'b1, "mfg L=1");
      pause_rate = 300;
      normal_run(2, 2, 9, 1'b1, "mfg droop model quiet");
      pause_rate = 0;

      // Droop warning in manufacturing mode takes the exit without the guard
      for (int n = 0; n < 3; n++) begin
        clear_scenario();
        set_run(2, 2, 6, 1'b1);
        @(posedge clk);
        reset_reference();
        droop_abort_at = cyc + 20 + n * 40;
        start_run();
        wait_idle(5000);
        if (exit_seen_at < 0) fail("manufacturing droop abort not seen");
        if (ref_done) fail("manufacturing droop abort ran to the flush");
      end
      clear_scenario();

      // Overrides staged late hold the window's first slot
      ready_delay_max = 60;
      ready_waits     = 0;
      normal_run(3, 3, 4, 1'b0, "unload_ready wait");
      normal_run(2, 2, 1, 1'b0, "unload_ready wait L=1");
      pause_rate = 200;
      fetch_max  = 40;
      normal_run(3, 2, 5, 1'b0, "unload_ready wait droop");
      pause_rate = 0;
      fetch_max  = 3;
      if (ready_waits == 0) fail("unload_ready wait never seen");
      ready_delay_max = 0;

      // Low-toggle selection through retries and droop pauses
      // The shares come from the shared random stream, so an interval of these
      // runs with share 0 gets a non-zero one and the runs always hold groups.
      for (int i = 0; i < 3; i++) begin
        if (rec_toggle[i] == '0) rec_toggle[i] = 3'(1 + $urandom % 7);
      end
      hold_steps = 0;
      normal_run(3, 4, 6, 1'b0, "low toggle");
      pause_rate = 200;
      normal_run(2, 5, 3, 1'b0, "low toggle droop");
      pause_rate = 0;
      clear_scenario();
      retry_on_interval = 1;
      normal_run(3, 3, 5, 1'b0, "low toggle retry");
      if (restarts != 1) fail("low toggle retry: no restart");
      if (hold_steps == 0) fail("no held step seen");

      // Diagnostic re-run of a middle and of the last interval
      clear_scenario();
      diag_tags         = 0;
      retry_on_interval = 1;
      retry_diag_mode   = 1'b1;
      ready_delay_max   = 20;
      normal_run(3, 3, 4, 1'b0, "diag re-run");
      if (restarts != 1) fail("diag re-run: no restart");
      if (diag_tags != 3 * 4) fail($sformatf("diag re-run: %0d diag tags", diag_tags));
      clear_scenario();
      diag_tags         = 0;
      retry_on_interval = 2;
      retry_diag_mode   = 1'b1;
      normal_run(3, 2, 3, 1'b0, "diag re-run last");
      if (diag_tags != 2 * 3) fail($sformatf("diag re-run last: %0d diag tags", diag_tags));
      clear_scenario();
      ready_delay_max = 0;
      for (int i = 0; i < 16; i++) rec_toggle[i] = '0;

      // Reset in mid-run, then a start in the first cycle after it
      for (int n = 0; n < 4; n++) begin
        set_run(3, 2, 5, 1'b0);
        reset_reference();
        start_run();
        repeat (20 + $urandom % 400) @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        #1;
        check_reset_values();
        @(posedge clk);
        rst_n <= 1'b1;
        reset_reference();
        start_run();
        wait_idle(20000);
        if (!ref_done) fail("run after a mid-run reset incomplete");
      end

      // Safe state forced in a window and inside a capture train
      for (int n = 0; n < 6; n++) begin
        clear_scenario();
        set_run(3, 2, 4, 1'b0);
        @(posedge clk);
        reset_reference();
        start_run();
        if (n < 2) begin
          repeat (80 + $urandom % 200) @(posedge clk);
        end else begin
          repeat (60) @(posedge clk);
          while (!to_occ.capture) @(posedge clk);
          repeat (K + n - 1) @(posedge clk);
        end
        force_safe.force_safe   <= 1'b1;
        force_safe.hold_quiesce <= 1'b1;
        repeat (40) @(posedge clk);
        if (tp_en != '0) fail("tp_en not zero in the safe state");
        rst_n <= 1'b0;
        @(posedge clk);
        force_safe <= '0;
        @(posedge clk);
        rst_n <= 1'b1;
        reset_reference();
      end

      // A retry order in manufacturing mode is dropped
      clear_scenario();
      retry_on_interval = 0;
      normal_run(2, 2, 4, 1'b1, "mfg retry order dropped");
      if (!retry_done) fail("mfg retry order never given");
      if (retry_starts != 0) fail("mfg retry order started a retry");
      clear_scenario();

      $display("K=%0d: %0d test-point commits, %0d with a nonzero word", K, tp_commits,
               tp_nonzero_commits);
      if (tp_nonzero_commits == 0) fail("no nonzero test-point word committed");
    end

    // Deterministic top-up intervals: slot choice, channels and last mark
    if (TestCase inside {"", "topup_shapes"}) begin
      clear_scenario();
      clear_topup();
      det_shifts = 0;
      set_topup(0, 1, 1);
      set_topup(2, 4, 8);
      normal_run(3, 4, 5, 1'b0, "topup D=1 and D=P");
      clear_topup();
      set_topup(0, 3, 2);
      set_topup(1, 2, 4);
      normal_run(2, 5, 3, 1'b0, "topup tail");
      clear_topup();
      set_topup(0, 1, 8);
      set_topup(1, 1, 1);
      normal_run(2, 1, 1, 1'b0, "topup single slot");
      clear_topup();
      set_topup(0, 3, 1);
      set_topup(1, 3, 2);
      set_topup(2, 3, 4);
      normal_run(3, 3, 1, 1'b0, "topup L=1");
      clear_topup();
      set_topup(0, 2, 8);
      normal_run(1, 2, 200, 1'b0, "topup L=200 C=8");
      clear_topup();
      set_topup(0, 1, 1);
      normal_run(1, 3, 200, 1'b0, "topup L=200 C=1");
      for (int n = 0; n < 6; n++) begin
        int i_count, p_count;
        i_count = 1 + $urandom % 4;
        p_count = 1 + $urandom % 5;
        clear_topup();
        for (int i = 0; i < i_count; i++) begin
          if ($urandom % 4 != 0) set_topup(i, 1 + $urandom % p_count, 1 << ($urandom % 4));
        end
        fetch_max = 1 + $urandom % 30;
        normal_run(i_count, p_count, 1 + $urandom % 12, 1'b0, "topup random");
      end
      fetch_max = 3;
      if (det_shifts == 0) fail("no deterministic shift seen");
      clear_topup();
    end

    // A slow stream source makes deterministic slots wait
    if (TestCase inside {"", "topup_wait"}) begin
      clear_scenario();
      clear_topup();
      stream_waits     = 0;
      stream_delay_min = 20;
      stream_delay_max = 90;
      set_topup(0, 2, 8);
      set_topup(1, 3, 1);
      set_topup(2, 3, 4);
      normal_run(3, 3, 6, 1'b0, "topup slow source");
      set_topup(0, 2, 8);
      normal_run(1, 2, 40, 1'b0, "topup slow source long window");
      stream_delay_min = 0;
      stream_delay_max = 250;
      fetch_min        = 5;
      fetch_max        = 60;
      ready_delay_max  = 30;
      for (int n = 0; n < 4; n++) begin
        clear_topup();
        for (int i = 0; i < 4; i++) set_topup(i, 1 + $urandom % 3, 1 << ($urandom % 4));
        normal_run(4, 3, 1 + $urandom % 9, 1'b0, "topup slow source random");
      end
      fetch_min        = 0;
      fetch_max        = 3;
      ready_delay_max  = 0;
      stream_delay_min = 0;
      stream_delay_max = 3;
      if (stream_waits == 0) fail("no stream wait seen");
      clear_topup();
    end

    // Retry and re-run of top-up intervals, with waits
    if (TestCase inside {"", "topup_retry"}) begin
      clear_topup();
      set_topup(0, 2, 2);
      set_topup(1, 3, 8);
      set_topup(2, 1, 1);
      for (int n = 0; n < 6; n++) begin
        clear_scenario();
        retry_on_interval = n % 3;
        retry_diag_mode   = (n >= 3);
        stream_delay_max  = (n % 2 == 0) ? 3 : 80;
        ready_delay_max   = retry_diag_mode ? 20 : 0;
        normal_run(3, 3, 4, 1'b0, "topup retry");
        if (restarts != 1 || retry_starts != 1) fail("topup retry: no restart");
      end
      clear_scenario();
      stream_delay_max = 3;
      ready_delay_max  = 0;
      clear_topup();
    end

    // Droop pauses at waiting slots and at the reseed of top-up intervals
    if (TestCase inside {"", "topup_droop"}) begin
      clear_scenario();
      stream_wait_pauses   = 0;
      stream_reseed_pauses = 0;
      pause_rate           = 400;
      for (int n = 0; n < 8; n++) begin
        clear_topup();
        for (int i = 0; i < 4; i++) set_topup(i, 1 + $urandom % 2, 1 << ($urandom % 4));
        stream_delay_min = 10;
        stream_delay_max = 120;
        normal_run(4, 2, 1 + $urandom % 6, 1'b0, "topup droop");
      end
      clear_scenario();
      retry_on_interval = 1;
      normal_run(3, 2, 3, 1'b0, "topup droop retry");
      pause_rate       = 0;
      stream_delay_min = 0;
      stream_delay_max = 3;
      $display("K=%0d: %0d droop pauses in stream waits, %0d at top-up reseeds", K,
               stream_wait_pauses, stream_reseed_pauses);
      if (stream_wait_pauses == 0) fail("no droop pause during a stream wait");
      if (stream_reseed_pauses == 0) fail("no droop pause at a top-up reseed");
      clear_scenario();
      clear_topup();
    end

    // Flush at start, stop and exit in every phase, and a reset mid-stream
    if (TestCase inside {"", "topup_flush"}) begin
      clear_topup();
      set_topup(0, 2, 4);
      set_topup(1, 2, 1);
      set_topup(2, 1, 8);
      for (int n = 0; n < 12; n++) begin
        clear_scenario();
        set_run(3, 2, 6, 1'b0);
        stream_delay_max = (n % 2 == 0) ? 3 : 60;
        @(posedge clk);
        reset_reference();
        exit_at_cycle = cyc + 2 + (n < 3 ? n * 3 : 10 + $urandom % 200);
        start_run();
        wait_idle(8000);
        if (exit_seen_at < 0) fail($sformatf("topup exit %0d not seen", n));
        if (run_flushes != 2) fail($sformatf("topup exit %0d: %0d flushes", n, run_flushes));
      end
      clear_scenario();
      set_run(3, 2, 5, 1'b0);
      @(posedge clk);
      reset_reference();
      stop_at = cyc + 150;
      start_run();
      wait_idle(8000);
      if (stop_seen_at < 0) fail("topup stop not raised");
      if (run_flushes != 2) fail($sformatf("topup stop: %0d flushes", run_flushes));
      for (int n = 0; n < 3; n++) begin
        clear_scenario();
        set_run(3, 2, 5, 1'b0);
        reset_reference();
        start_run();
        repeat (20 + $urandom % 300) @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        #1;
        if (to_decomp_ctrl != '0) fail("decompressor control not at reset values");
        @(posedge clk);
        rst_n <= 1'b1;
        reset_reference();
        start_run();
        wait_idle(20000);
        if (!ref_done) fail("topup run after a mid-run reset incomplete");
      end
      stream_delay_max = 3;
      clear_scenario();
      clear_topup();
    end

    // Manufacturing mode ignores the top-up fields
    if (TestCase inside {"", "topup_mfg"}) begin
      int steps_before;
      clear_scenario();
      for (int i = 0; i < 16; i++) set_topup(i, 1, 8);
      steps_before = stream_steps;
      normal_run(2, 3, 5, 1'b1, "topup fields in manufacturing mode");
      normal_run(1, 1, 1, 1'b1, "topup fields in manufacturing mode, one slot");
      if (stream_steps != steps_before) fail("stream steps in manufacturing mode");
      clear_topup();
    end

    $display(
        "K=%0d: %0d stream steps, %0d flushes, %0d stream wait cycles, %0d deterministic shifts",
        K, stream_steps, stream_flushes, stream_waits, det_shifts);
    done = 1'b1;
  end

endmodule
