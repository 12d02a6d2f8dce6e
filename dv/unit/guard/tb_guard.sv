// Guard unit testbench
//
// We drive every input bundle from a small model of a run: windows of shift
// pulses and captures, record commits with their index, unload tags and
// signatures, and the isolation handshakes around them. The model follows the
// guard's retry, diagnostic re-run, stop and exit orders like the sequencer
// does. Expected log contents come from the classification rules written out
// again below, and timings are checked against the figures of the interface
// specification. The test-point word is committed at each interval's first
// shift as the sequencer does, and faults change the port against that model.
// tp_mode follows our clock-controller state unless a case forces it.
// Top-up streams are injected slice by slice as the unpacker would, from
// streams built to the interface specification's bit numbering.
// The last part forces the cause flops and reductions of one error rail at a
// time.
// TestCase keeps one case of the sequence, or every case when empty. It is a
// parameter rather than a plusarg so that Verilator drops the other cases,
// which are most of the build time.
module tb_guard #(
    parameter string TestCase = ""
);
  import uvl_pkg::*;
  bind uvl_guard_log uvl_cover_guard u_cover_guard (.*);
  bind uvl_guard_health uvl_cover_health u_cover_health (.*);
  bind uvl_guard uvl_cover_backstop u_cover_backstop (.*);
  bind uvl_guard_count uvl_cover_count u_cover_count (.*);
  bind uvl_guard_stimulus uvl_cover_stimulus u_cover_stimulus (.*);
  bind uvl_guard uvl_guard_check u_guard_check (.*);
  bind uvl_guard_stimulus uvl_guard_stimulus_check u_guard_stimulus_check (.*);
  bind uvl_guard_stream uvl_guard_stream_check u_guard_stream_check (.*);
  bind uvl_guard_count uvl_guard_count_check u_guard_count_check (.*);

  localparam int unsigned ClkHalfPeriod = 1562;
  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned CompareLatency = 3;
  localparam int unsigned DecisionWait = 6;
  localparam longint unsigned ExitLatencyMax = 4;
  localparam longint unsigned HandoffBound = 256;
  localparam int unsigned RandomRuns = 100;

  // Clock, reset and bookkeeping
  logic            clk;
  logic            rst_n = 1'b0;
  int unsigned     seed = 1;
  int unsigned     error_count = 0;
  int unsigned     check_count = 0;
  longint unsigned cycle;

  initial begin
    clk   = 1'b0;
    cycle = 0;
  end

  always #(ClkHalfPeriod) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: cycle watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  task automatic report_error(input string message);
    error_count++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  task automatic expect_true(input bit condition, input string message);
    check_count++;
    if (!condition) report_error(message);
  endtask

  // Guard inputs
  cfg_t                          cfg;
  cfg_len_t                      cfg_inv;
  cmd_t                          cmd;
  seq_guard_t                    seq_events;
  seq_state_e                    seq_state;
  seq_unload_t                   unload;
  seq_prpg_t                     prpg_ctrl;
  record_head_t                  record;
  store_guard_t                  store_status;
  store_state_e                  store_state;
  prpg_guard_t                   prpg_parity;
  decomp_prpg_t                  decomp_inject;
  decomp_guard_t                 decomp_stream;
  misr_guard_t                   misr_sig;
  occ_guard_t                    occ_events;
  occ_state_e                    occ_state;
  isol_guard_t                   isol_status;
  isol_state_e                   isol_state;
  logic          [TP_GROUPS-1:0] tp_register;
  logic          [TP_GROUPS-1:0] tp_port;
  logic                          tp_mode;

  // Guard outputs
  guard_seq_t                    guard_seq;
  guard_diag_t                   guard_diag;
  guard_isol_t                   guard_force;
  log_t                          guard_log;
  logic                          safe_err_p;
  logic                          safe_err_n;

  // Test-point mode as the clock controller drives it: high exactly in TEST
  // and CAPTURE. A case can hold it at a level instead.
  bit                            tp_mode_forced = 1'b0;
  logic                          tp_mode_level = 1'b0;

  assign tp_mode = tp_mode_forced ? tp_mode_level
                                  : (occ_state == OCC_TEST) || (occ_state == OCC_CAPTURE);

  // Run status as the sequencer reports it to the register file: both bits
  // are "state not idle", from flops loaded with the state register. A case
  // can hold either bit at a level.
  status_t access_status;
  bit      status_stuck_run = 1'b0;
  bit      status_stuck_busy = 1'b0;
  logic    status_stuck_level = 1'b0;

  always_comb begin
    access_status            = '0;
    access_status.run_active = status_stuck_run ? status_stuck_level : seq_state != SEQ_IDLE;
    access_status.isol_busy  = status_stuck_busy ? status_stuck_level : seq_state != SEQ_IDLE;
  end

  uvl_guard u_guard (
      .clk                 (clk),
      .rst_n               (rst_n),
      .access_unit_cfg     (cfg),
      .access_guard_cfg_inv(cfg_inv),
      .access_unit_cmd     (cmd),
      .seq_guard_events    (seq_events),
      .seq_guard_state     (seq_state),
      .seq_access_status   (access_status),
      .seq_unload_tag      (unload),
      .seq_prpg_ctrl       (prpg_ctrl),
      .store_guard_record  (record),
      .store_guard_status  (store_status),
      .store_guard_state   (store_state),
      .prpg_guard_parity   (prpg_parity),
      .decomp_prpg_inject  (decomp_inject),
      .decomp_guard_stream (decomp_stream),
      .misr_guard_sig      (misr_sig),
      .occ_guard_events    (occ_events),
      .occ_guard_state     (occ_state),
      .isol_guard_status   (isol_status),
      .isol_guard_state    (isol_state),
      .access_unit_tp      (tp_register),
      .tp_en               (tp_port),
      .tp_mode             (tp_mode),
      .guard_seq_ctrl      (guard_seq),
      .guard_diag_ctrl     (guard_diag),
      .guard_isol_force    (guard_force),
      .guard_access_log    (guard_log),
      .safe_err_p          (safe_err_p),
      .safe_err_n          (safe_err_n)
  );

  // Output monitor
  bit                     retry_seen;
  int unsigned            retry_interval_seen;
  int unsigned            retry_strobes;
  bit                     exit_seen;
  longint unsigned        exit_cycle;
  bit                     stop_seen;
  bit                     force_seen;
  longint unsigned        force_cycle;
  bit                     pair_bad_seen;
  bit                     pair_clear_seen;
  bit                     rerun_ordered;
  int unsigned            rerun_strobes;
  bit              [15:0] no_table_seen;
  longint unsigned        stop_cycle;
  longint unsigned        rerun_compare_cycle;
  longint unsigned        last_order_cycle;
  bit                     good_seen;
  bit                     undefined_seen;
  bit                     lock_differs_seen;
  bit                     lock_open_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (guard_seq.retry) begin
        retry_seen          <= 1'b1;
        retry_interval_seen <= int'(guard_seq.retry_interval);
        last_order_cycle    <= cycle + 1;
        if (guard_seq.retry_diag) begin
          rerun_ordered <= 1'b1;
          rerun_strobes <= rerun_strobes + 1;
        end else begin
          retry_strobes <= retry_strobes + 1;
        end
      end
      if (guard_diag.no_table) no_table_seen[guard_diag.interval] <= 1'b1;
      if (guard_seq.stop && !stop_seen) stop_cycle <= cycle + 1;
      if (guard_seq.exit_run && !exit_seen) begin
        exit_seen  <= 1'b1;
        exit_cycle <= cycle + 1;
      end
      if (guard_seq.stop) stop_seen <= 1'b1;
      if (guard_force.force_safe && !force_seen) begin
        force_seen  <= 1'b1;
        force_cycle <= cycle + 1;
      end
      if (safe_err_p == safe_err_n) pair_bad_seen <= 1'b1;
      if (!safe_err_p && safe_err_n) pair_clear_seen <= 1'b1;
      if (guard_log.result inside {RESULT_PASS, RESULT_INTERMITTENT, RESULT_COMPLETE}) begin
        good_seen <= 1'b1;
      end
      if (!(guard_log.result inside {RESULT_NONE, RESULT_FAIL, RESULT_BIST_FAULT, RESULT_ABORTED,
                                     RESULT_RUNNING, RESULT_COMPLETE, RESULT_INTERMITTENT,
                                     RESULT_PASS})) begin
        undefined_seen <= 1'b1;
      end
      // The register file's lock follows the running code outside the
      // backstop's window, and no run is left unlocked while the sequencer is
      // out of idle
      if (guard_log.run_lock != (guard_log.result == RESULT_RUNNING)) lock_differs_seen <= 1'b1;
      if (seq_state != SEQ_IDLE && !guard_log.run_lock) lock_open_seen <= 1'b1;
    end
  end

  task automatic clear_monitor();
    retry_seen        = 1'b0;
    retry_strobes     = 0;
    rerun_ordered     = 1'b0;
    rerun_strobes     = 0;
    no_table_seen     = '0;
    exit_seen         = 1'b0;
    stop_seen         = 1'b0;
    force_seen        = 1'b0;
    pair_bad_seen     = 1'b0;
    pair_clear_seen   = 1'b0;
    good_seen         = 1'b0;
    undefined_seen    = 1'b0;
    lock_differs_seen = 1'b0;
    lock_open_seen    = 1'b0;
  endtask

  // Clock-controller trains
  // Every capture start draws the committed setting's pulses on the next
  // edges, as the interface specification places them: A on consecutive
  // edges, B on every second edge from a B edge of random parity. The train
  // stops when the guard orders the exit, as the stop cuts it in the block.
  // Faults add an A pulse, drop the last B pulse, swap the order or widen the
  // stagger.
  typedef enum int {
    TRAIN_CLEAN,
    TRAIN_EXTRA_A,
    TRAIN_MISSING_B,
    TRAIN_SWAPPED,
    TRAIN_WIDE_STAGGER
  } train_fault_e;

  localparam int unsigned TrainBits = 16;
  localparam int unsigned TrainWait = 12;

  train_fault_e                 train_fault = TRAIN_CLEAN;
  cap_cfg_t                     committed_capture = '0;
  bit                           train_fault_armed = 1'b0;
  bit                           train_start_seen = 1'b0;
  bit                           train_exit_seen = 1'b0;
  cap_cfg_t                     train_start_setting;
  logic         [TrainBits-1:0] train_a_bits = '0;
  logic         [TrainBits-1:0] train_b_bits = '0;
  int unsigned                  trains_drawn = 0;

  task automatic draw_train(input cap_cfg_t setting, input train_fault_e fault,
                            output logic [TrainBits-1:0] bits_a,
                            output logic [TrainBits-1:0] bits_b);
    int unsigned count_a;
    int unsigned count_b;
    int unsigned first_a;
    int unsigned first_b;
    int unsigned b_parity;
    int unsigned stagger;
    bit          b_first;
    count_a  = int'(setting.pulses_a_m1) + 1;
    count_b  = int'(setting.pulses_b_m1) + 1;
    stagger  = int'(setting.stagger) + (fault == TRAIN_WIDE_STAGGER ? 2 : 0);
    b_first  = setting.b_first ^ (fault == TRAIN_SWAPPED);
    b_parity = $urandom_range(0, 1);
    if (b_first) begin
      first_b = b_parity;
      first_a = first_b + stagger;
    end else begin
      first_a = 0;
      first_b = stagger;
      if (first_b % 2 != b_parity) first_b++;
    end
    if (fault == TRAIN_EXTRA_A) count_a++;
    if (fault == TRAIN_MISSING_B) count_b--;
    bits_a = '0;
    bits_b = '0;
    for (int unsigned n = 0; n < count_a; n++) bits_a[first_a+n] = 1'b1;
    for (int unsigned n = 0; n < count_b; n++) bits_b[first_b+2*n] = 1'b1;
  endtask

  always @(posedge clk) begin
    train_start_seen    <= rst_n && occ_events.capture_start;
    train_start_setting <= (cfg.len.mode == MODE_MFG) ? cfg.capture : committed_capture;
    train_exit_seen     <= guard_seq.exit_run;
  end

  always @(negedge clk) begin
    if (!rst_n || train_exit_seen) begin
      train_a_bits = '0;
      train_b_bits = '0;
    end else if (train_start_seen) begin
      draw_train(train_start_setting, train_fault_armed ? train_fault : TRAIN_CLEAN, train_a_bits,
                 train_b_bits);
      train_fault_armed = 1'b0;
      trains_drawn++;
    end
    occ_events.capture_pulse_a = train_a_bits[0];
    occ_events.capture_pulse_b = train_b_bits[0];
    train_a_bits               = train_a_bits >> 1;
    train_b_bits               = train_b_bits >> 1;
  end

  // Low-toggle selection as the interface specification words it, and the
  // ring steps with their hold groups. Faults flip a held group, hold the
  // last step or the reseed step, keep the share one too high, skip the
  // selector step or keep the selector running over a retry.
  typedef enum int {
    TOGGLE_CLEAN,
    TOGGLE_FLIP_GROUP,
    TOGGLE_HOLD_LAST,
    TOGGLE_HOLD_RESEED,
    TOGGLE_SHARE_HIGH,
    TOGGLE_NO_STEP,
    TOGGLE_RETRY_RUNNING
  } toggle_fault_e;

  bit                  toggle_model = 1'b0;
  bit                  stimulus_given = 1'b0;
  toggle_fault_e       toggle_fault = TOGGLE_CLEAN;
  logic          [2:0] shares                      [NUM_INTERVALS_MAX];
  cap_cfg_t            capture_settings            [NUM_INTERVALS_MAX];
  int unsigned         held_steps = 0;

  function automatic logic [NUM_CHAIN_GROUPS-1:0] spec_selection(
      input int unsigned interval, input int unsigned pattern, input int unsigned share);
    logic [7:0] selector;
    selector = 8'h80 | 8'(interval);
    for (int unsigned p = 0; p < pattern; p++) begin
      selector = {selector[6:0], 1'b0} ^ (selector[7] ? 8'h1D : 8'h00);
    end
    spec_selection = '0;
    for (int unsigned k = 0; k < share; k++) spec_selection[(int'(selector[2:0])+k)%8] = 1'b1;
  endfunction

  function automatic cap_cfg_t random_capture();
    cap_cfg_t setting;
    setting.pulses_a_m1 = 2'($urandom_range(0, 3));
    setting.pulses_b_m1 = 2'($urandom_range(0, 3));
    setting.b_first     = 1'($urandom_range(0, 1));
    setting.stagger     = 3'($urandom_range(0, 6));
    return setting;
  endfunction

  // Cycle stepping
  // Inputs change at the falling edge. Strobes last exactly one cycle.
  bit clear_stuck = 1'b0;

  task automatic step();
    @(negedge clk);
    cmd.start                = 1'b0;
    cmd.abort                = 1'b0;
    cmd.log_clear            = clear_stuck;
    seq_events.load_commit   = 1'b0;
    seq_events.pending_load  = 1'b0;
    seq_events.window_start  = 1'b0;
    seq_events.retry_start   = 1'b0;
    seq_events.progress      = 1'b0;
    seq_events.flush_done    = 1'b0;
    seq_events.tp_commit     = 1'b0;
    unload.sample            = 1'b0;
    misr_sig.sig_valid       = 1'b0;
    occ_events.shift_pulse   = 1'b0;
    occ_events.capture_start = 1'b0;
    prpg_ctrl                = '0;
    decomp_inject            = '0;
    decomp_stream            = '0;
  endtask

  task automatic steps(input int unsigned count);
    repeat (count) step();
  endtask

  // Configuration
  task automatic set_config(input int unsigned intervals, input int unsigned patterns,
                            input logic [SHIFT_LEN_W-1:0] shift_len,
                            input logic [RETRY_W-1:0] retry_limit, input bit stop_on_fail);
    cfg                   = '0;
    cfg.len.mode          = MODE_BIST;
    cfg.len.interval_last = INTERVAL_W'(intervals - 1);
    cfg.len.pattern_last  = PATTERN_W'(patterns - 1);
    cfg.len.shift_len     = shift_len;
    cfg.retry_limit       = retry_limit;
    cfg.stop_on_fail      = stop_on_fail;
    cfg.droop_resume      = DROOP_RESUME_RESET;
    cfg.droop_limit       = DROOP_LIMIT_RESET;
    cfg.wdog_qch          = 16'd200;
    cfg.wdog_otp          = 16'd150;
    cfg.wdog_reset        = 16'd300;
    cfg.wdog_progress     = 16'd400;
    cfg_inv               = ~cfg.len;
  endtask

  task automatic drive_idle();
    cmd            = '0;
    seq_events     = '0;
    seq_state      = SEQ_IDLE;
    unload         = '0;
    prpg_ctrl      = '0;
    record         = '0;
    store_status   = '0;
    store_state    = STORE_IDLE;
    prpg_parity    = '0;
    decomp_inject  = '0;
    decomp_stream  = '0;
    misr_sig       = '0;
    occ_events     = '0;
    occ_state      = OCC_FUNCTIONAL;
    isol_status    = '0;
    isol_state     = ISOL_IDLE;
    tp_register    = '0;
    tp_port        = '0;
    tp_mode_forced = 1'b0;
  endtask

  task automatic apply_reset(input int unsigned low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    repeat (low_cycles) @(negedge clk);
    rst_n = 1'b1;
    clear_monitor();
  endtask

  // Reference classification
  typedef struct {
    int unsigned intervals;
    int unsigned patterns;
    int unsigned shift_len;
    int unsigned retry_limit;
    bit          stop_on_fail;
    bit [3:0]    mismatch[NUM_INTERVALS_MAX];
    bit          index_stuck;
    bit          tag_stuck;
    bit          diag_enable;
    bit [15:0]   no_table;
  } plan_t;

  typedef struct {
    result_e          result;
    bit [CAUSE_W-1:0] cause;
    bit [3:0]         interval_class[NUM_INTERVALS_MAX];
    bit [RETRY_W-1:0] retries[NUM_INTERVALS_MAX];
    bit               error;
    int unsigned      retries_total;
    int               last_compared;
    int unsigned      last_attempt;
    int unsigned      reruns_total;
    bit [15:0]        no_table;
  } expect_t;

  function automatic expect_t classify(input plan_t plan);
    expect_t     expected;
    int unsigned attempt;
    bit          any_fail;
    bit          any_intermittent;
    expected.cause         = '0;
    expected.retries_total = 0;
    expected.last_compared = -1;
    expected.last_attempt  = 0;
    expected.reruns_total  = 0;
    expected.no_table      = '0;
    any_fail               = 1'b0;
    any_intermittent       = 1'b0;
    for (int i = 0; i < NUM_INTERVALS_MAX; i++) begin
      expected.interval_class[i] = RESULT_NONE;
      expected.retries[i]        = '0;
    end
    for (int i = 0; i < int'(plan.intervals); i++) begin
      attempt = 0;
      while (plan.mismatch[i][attempt] && attempt < plan.retry_limit) attempt++;
      expected.retries[i] = RETRY_W'(attempt);
      expected.retries_total += attempt;
      expected.last_compared = i;
      expected.last_attempt  = attempt;
      if (attempt > 0 || plan.mismatch[i][attempt]) expected.cause[CAUSE_MISMATCH] = 1'b1;
      if (plan.mismatch[i][attempt]) begin
        expected.interval_class[i] = RESULT_FAIL;
        any_fail                   = 1'b1;
        // A final fail is re-run once for diagnostics unless it has no table
        if (plan.diag_enable && plan.no_table[i]) expected.no_table[i] = 1'b1;
        else if (plan.diag_enable) expected.reruns_total++;
        if (plan.stop_on_fail) break;
      end else if (attempt > 0) begin
        expected.interval_class[i] = RESULT_INTERMITTENT;
        any_intermittent           = 1'b1;
      end else begin
        expected.interval_class[i] = RESULT_PASS;
      end
    end
    if (any_fail) expected.result = RESULT_FAIL;
    else if (any_intermittent) expected.result = RESULT_INTERMITTENT;
    else expected.result = RESULT_PASS;
    expected.error = expected.result != RESULT_PASS;
    return expected;
  endfunction

  // Run model
  logic            [MISR_W-1:0] signatures                      [NUM_INTERVALS_MAX];
  logic            [MISR_W-1:0] last_driven_signature;
  int unsigned                  attempts                        [NUM_INTERVALS_MAX];
  longint unsigned              cause_cycle;
  bit                           flush_enable;
  bit                           abort_after_flush;
  bit                           abort_before_retry_start = 1'b0;
  int                           rerun_interval = -1;
  bit                           abort_in_rerun = 1'b0;
  bit                           abandoned_compare = 1'b0;

  // Top-up streams and the unpacker, as the interface specification words
  // them: slot s = p*L + k of an attempt injects stream bits s*C to
  // s*C+C-1 on channels 0 to C-1, each channel on ring bits 8c and 8c+4.
  // A word is left after its last C bits or at the last deterministic slot,
  // and its parity is the XOR of its 64 bits, whose left-over bits are 0.
  // The slice of a shift is driven in the cycle before its shift pulse.
  // Faults flip an injected bit, drop the last flag, give the record a
  // length one word off, inject into a slot that is not deterministic, or
  // leave a deterministic slot without its injection.
  localparam int unsigned TopupWordsMax = 64;

  typedef enum int {
    TOPUP_CLEAN,
    TOPUP_FLIP,
    TOPUP_LAST_MISSING,
    TOPUP_LEN_SHORT,
    TOPUP_LEN_LONG,
    TOPUP_OUTSIDE,
    TOPUP_MISSING,
    TOPUP_HOLD
  } topup_fault_e;

  bit                  topup_model = 1'b0;
  int unsigned         topup_d                   [NUM_INTERVALS_MAX];
  int unsigned         topup_c                   [NUM_INTERVALS_MAX];
  int unsigned         topup_words               [NUM_INTERVALS_MAX];
  logic         [63:0] topup_stream              [NUM_INTERVALS_MAX] [TopupWordsMax];
  topup_fault_e        topup_fault = TOPUP_CLEAN;
  int                  topup_fault_window = -1;
  int                  topup_fault_interval = -1;
  int unsigned         topup_fault_shift = 0;
  int unsigned         topup_slices = 0;
  int unsigned         topup_words_done = 0;

  // Stream of one interval for D, C and L, with random care bits
  function automatic void topup_setup(input int unsigned interval, input int unsigned d,
                                      input int unsigned c, input int unsigned shift_len);
    int unsigned bits;
    bits                  = d * shift_len * c;
    topup_d[interval]     = d;
    topup_c[interval]     = c;
    topup_words[interval] = (bits + 63) / 64;
    for (int unsigned w = 0; w < TopupWordsMax; w++) begin
      topup_stream[interval][w] = {$urandom, $urandom};
      for (int unsigned b = 0; b < 64; b++) begin
        if (w * 64 + b >= bits) topup_stream[interval][w][b] = 1'b0;
      end
    end
  endfunction

  function automatic record_topup_t topup_record(input int unsigned interval);
    record_topup_t word;
    word              = '0;
    word.det_patterns = TOPUP_D_W'(topup_d[interval]);
    word.channels     = TOPUP_C_W'(topup_c[interval]);
    word.stream_addr  = 16'h0800;
    word.stream_len   = TOPUP_LEN_W'(topup_words[interval]);
    if (topup_fault == TOPUP_LEN_SHORT && topup_fault_interval == int'(interval)) begin
      word.stream_len++;
    end
    if (topup_fault == TOPUP_LEN_LONG && topup_fault_interval == int'(interval)) begin
      word.stream_len--;
    end
    return word;
  endfunction

  // Injection for shift k of a window, in the cycle before its pulse
  task automatic topup_slice(input plan_t plan, input int unsigned window,
                             input int unsigned shift);
    int unsigned interval;
    int unsigned pattern;
    int unsigned slot;
    int unsigned first_bit;
    int unsigned word;
    bit          faulty;
    logic        value;
    if (!topup_model || window >= plan.intervals * plan.patterns) return;
    interval = window / plan.patterns;
    pattern  = window % plan.patterns;
    faulty   = topup_fault_window == int'(window) && topup_fault_shift == shift;
    if (pattern >= topup_d[interval]) begin
      if (faulty && topup_fault == TOPUP_OUTSIDE) begin
        cause_cycle             = cycle + 1;
        decomp_inject.valid     = 1'b1;
        decomp_inject.inject[0] = 1'b1;
        decomp_inject.inject[4] = 1'b1;
      end
      return;
    end
    slot      = pattern * plan.shift_len + shift;
    first_bit = slot * topup_c[interval];
    word      = first_bit / 64;
    if (faulty && topup_fault == TOPUP_MISSING) begin
      cause_cycle = cycle + 1;
      return;
    end
    decomp_inject.valid = 1'b1;
    for (int unsigned channel = 0; channel < topup_c[interval]; channel++) begin
      value = topup_stream[interval][word][first_bit%64+channel];
      if (faulty && topup_fault == TOPUP_FLIP && channel == topup_c[interval] - 1) value = ~value;
      decomp_inject.inject[INJECT_STRIDE*channel]               = value;
      decomp_inject.inject[INJECT_STRIDE*channel+INJECT_OFFSET] = value;
    end
    topup_slices++;
    if ((first_bit % 64) + topup_c[interval] == 64
        || slot + 1 == topup_d[interval] * plan.shift_len) begin
      decomp_stream.word_done = 1'b1;
      decomp_stream.parity    = ^topup_stream[interval][word];
      decomp_stream.last      = word + 1 == topup_words[interval];
      if (topup_fault == TOPUP_LAST_MISSING && decomp_stream.last
          && topup_fault_interval == int'(interval)) begin
        decomp_stream.last = 1'b0;
      end
      topup_words_done++;
    end
  endtask

  // Test-point words as the sequencer commits them, and the faults on them
  bit                   tp_enable = 1'b0;
  bit                   tp_words_given = 1'b0;
  logic [TP_GROUPS-1:0] tp_words                    [NUM_INTERVALS_MAX];
  logic [TP_GROUPS-1:0] tp_commit_flip = '0;
  bit                   tp_left_at_exit = 1'b0;
  bit                   tp_isol_first = 1'b0;
  bit                   tp_drop_with_isol = 1'b0;
  bit                   tp_mode_glitch_armed = 1'b0;

  // Test-point word changes at the wrong edge with the right word, the
  // sequencer's commit strobe moved with it: before the first shift, at the
  // second shift, in the flush window, at a shift of the window that a retry
  // abandons, and at the second shift of a manufacturing run
  typedef enum int {
    TP_TIME_NONE,
    TP_TIME_EARLY,
    TP_TIME_LATE,
    TP_TIME_FLUSH,
    TP_TIME_ABANDONED,
    TP_TIME_LOST
  } tp_time_e;
  tp_time_e tp_time_fault = TP_TIME_NONE;
  // Commits of the faulty window that pass before the lost one
  int       tp_lost_pass = 0;
  // Window whose commit edge meets an ABORT
  int       tp_exit_window = -1;
  int       tp_time_window = -1;
  // Run status held at a level from this window on
  int       status_fault_window = -1;
  // The log's ending flop held at 1 from this window on
  int       ending_fault_window = -1;
  bit       status_fault_busy = 1'b0;

  typedef enum int {
    FAULT_NONE,
    FAULT_ABORT_WINDOWS,
    FAULT_ABORT_QUIESCE,
    FAULT_DENY,
    FAULT_DROOP,
    FAULT_PHASE,
    FAULT_CONFIG,
    FAULT_ABORT_AND_PARITY,
    FAULT_SHORT_WINDOW,
    FAULT_MISSING_CAPTURE,
    FAULT_EARLY_END,
    FAULT_EXTRA_WINDOW,
    FAULT_NO_FLUSH,
    FAULT_ABORT_IN_EXIT,
    FAULT_WAKE_TIMEOUT,
    FAULT_RUNAWAY_SHIFT,
    FAULT_RUNAWAY_CAPTURE,
    FAULT_TP_FLIP,
    FAULT_TP_WRONG_COMMIT,
    FAULT_TP_STALE,
    FAULT_TP_MODE_LOW,
    FAULT_TP_MODE_GLITCH,
    FAULT_NO_PULSES
  } fault_e;

  typedef enum int {
    STUCK_NONE,
    STUCK_ISOL,
    STUCK_SEQ,
    STUCK_SEQ_IDLE,
    STUCK_SEQ_ACTIVE
  } stuck_e;

  bit stale_run_ended;

  task automatic start_run();
    step();
    cmd.start = 1'b1;
    step();
    seq_events.run_active = 1'b1;
    seq_state             = SEQ_ENTRY;
    isol_state            = ISOL_QUIESCE;
  endtask

  // Quiesce with the ports answering after a few cycles
  task automatic quiesce(input int unsigned answer_cycles);
    isol_status.qch_wait = 1'b1;
    isol_status.busy     = 1'b1;
    steps(answer_cycles);
    isol_status.qch_wait     = 1'b0;
    isol_status.all_accepted = 1'b1;
    isol_state               = ISOL_ACTIVE;
    seq_state                = SEQ_SHIFT;
    occ_state                = OCC_TEST;
    seq_events.progress      = 1'b1;
    step();
  endtask

  // Exit: handoff, acknowledge and wake-up as uvl_isol reports them
  task automatic exit_sequence(input stuck_e stuck, input bit wake_timeout = 1'b0);
    if (tp_isol_first) begin
      // uvl_isol starts the exit while the sequencer still shows its window
      // state and word
      isol_state = ISOL_SE_OFF;
      if (tp_drop_with_isol) tp_port = '0;
      steps(3);
    end
    seq_state  = SEQ_EXIT;
    isol_state = ISOL_HANDOFF;
    if (!tp_left_at_exit) tp_port = '0;
    steps(3);
    if (stuck == STUCK_NONE || stuck == STUCK_SEQ_ACTIVE) begin
      isol_status.handoff_request = 1'b1;
      isol_status.ack_wait        = 1'b1;
      steps(10);
      isol_status.ack_wait = 1'b0;
      seq_events.progress  = 1'b1;
      steps(4);
      isol_status.handoff_request = 1'b0;
      isol_status.all_accepted    = 1'b0;
      steps(4);
      if (wake_timeout) begin
        // A port that never wakes: logged, and no forced state after the handoff
        isol_status.qch_wait = 1'b1;
        steps(int'(cfg.wdog_qch) + 8);
        isol_status.qch_wait = 1'b0;
        steps(int'(HandoffBound));
      end
      if (stuck == STUCK_SEQ_ACTIVE) begin
        // The handoff is done and the partition released, but the sequencer
        // keeps run_active and its entry request high, so uvl_isol waits in
        // its exit-done state
        isol_state = ISOL_EXIT_DONE;
        steps(GUARD_RELEASE_CYCLES + 4);
        stale_run_ended = guard_log.result != RESULT_RUNNING;
        steps(int'(HandoffBound));
      end
    end else if (stuck == STUCK_SEQ_IDLE) begin
      // The sequencer drops run_active without starting the exit, so the
      // guard sees the run end while the partition is still clamped
      seq_events.run_active = 1'b0;
      seq_state             = SEQ_IDLE;
      steps(int'(HandoffBound) + 20);
    end else begin
      // Nothing answers, the guard's own path has to act
      steps(int'(HandoffBound) + 20);
    end
    seq_events.run_active = 1'b0;
    isol_status.busy      = 1'b0;
    seq_state             = SEQ_IDLE;
    isol_state            = ISOL_IDLE;
    occ_state             = OCC_FUNCTIONAL;
    tp_port               = '0;
    steps(6);
  endtask

  // Ring step of one shift. Every step of a load window but its last holds
  // the window's selection.
  int     toggle_fault_window = -1;
  int     train_fault_window = -1;
  int     train_cut_window = -1;
  fault_e train_cut = FAULT_ABORT_WINDOWS;
  bit     toggle_after_retry = 1'b0;

  task automatic drive_ring_step(input plan_t plan, input int unsigned window,
                                 input int unsigned shift);
    int unsigned interval;
    int unsigned pattern;
    int unsigned share;
    bit          held;
    bit          faulty;
    interval = window / plan.patterns;
    pattern  = window % plan.patterns;
    share    = interval < NUM_INTERVALS_MAX ? int'(shares[interval]) : 0;
    held     = window < plan.intervals * plan.patterns && shift + 1 < plan.shift_len;
    // A top-up interval holds no group whatever its LOW_TOGGLE says
    if (topup_model && interval < NUM_INTERVALS_MAX && topup_d[interval] != 0
        && !(topup_fault == TOPUP_HOLD && topup_fault_interval == int'(interval))) begin
      share = 0;
    end
    faulty         = toggle_fault_window == int'(window);
    prpg_ctrl.step = 1'b1;
    if (faulty && toggle_fault == TOGGLE_SHARE_HIGH) share++;
    if (faulty && toggle_fault == TOGGLE_NO_STEP) pattern--;
    if (faulty && toggle_fault == TOGGLE_RETRY_RUNNING && toggle_after_retry) begin
      pattern += plan.patterns;
    end
    if (held) prpg_ctrl.hold_groups = spec_selection(interval, pattern, share);
    if (held && prpg_ctrl.hold_groups != '0) held_steps++;
    if (faulty && toggle_fault == TOGGLE_FLIP_GROUP && shift == 0) begin
      prpg_ctrl.hold_groups ^= NUM_CHAIN_GROUPS'(1) << $urandom_range(0, NUM_CHAIN_GROUPS - 1);
    end
    if (faulty && toggle_fault == TOGGLE_HOLD_LAST && shift + 1 == plan.shift_len) begin
      prpg_ctrl.hold_groups = spec_selection(interval, pattern, share) | NUM_CHAIN_GROUPS'(1);
    end
    if (faulty && shift == 0 && toggle_fault != TOGGLE_HOLD_RESEED) cause_cycle = cycle + 1;
    if (faulty && toggle_fault == TOGGLE_HOLD_LAST && shift + 1 == plan.shift_len) begin
      cause_cycle = cycle + 1;
    end
  endtask

  // One window: optional record commit, unload tag, shifts, capture, compare
  task automatic run_window(input plan_t plan, input int unsigned window, input bit unload_valid,
                            input int unsigned shifts, input bit capture);
    int unsigned                      interval;
    int unsigned                      pattern;
    int unsigned                      unload_interval;
    int unsigned                      unload_pattern;
    logic        [    INTERVAL_W-1:0] record_interval;
    bit                               loads;
    bit                               compares;
    logic        [$clog2(MISR_W)-1:0] flip_bit;
    bit                               glitch;

    interval        = window / plan.patterns;
    pattern         = window % plan.patterns;
    loads           = window < plan.intervals * plan.patterns;
    unload_interval = (window - 1) / plan.patterns;
    unload_pattern  = (window - 1) % plan.patterns;
    compares        = unload_valid && unload_pattern == plan.patterns - 1;
    record_interval = INTERVAL_W'(plan.index_stuck ? (interval & 7) : interval);

    // Record commit at the first window of an interval
    if (loads && pattern == 0) begin
      record.index            = record_interval;
      record.signature        = signatures[record_interval];
      record.diag_addr        = plan.no_table[record_interval] ? 16'h0000 : 16'h0400;
      record.tp_word          = tp_words[record_interval];
      record.capture          = capture_settings[interval];
      record.low_toggle       = shares[interval];
      record.topup            = topup_model ? topup_record(interval) : '0;
      committed_capture       = capture_settings[interval];
      seq_events.load_commit  = 1'b1;
      seq_events.window_start = 1'b1;
      seq_events.progress     = 1'b1;
      if (tp_time_fault == TP_TIME_EARLY && tp_time_window == int'(window)) begin
        cause_cycle          = cycle + 1;
        tp_port              = tp_words[record_interval];
        seq_events.tp_commit = 1'b1;
      end
      step();

      // The store frees this record's stage in the interval's first window
      // and shows the next record, so its capture setting is on the port
      // while this interval's trains run
      if (interval + 1 < plan.intervals) record.capture = capture_settings[interval+1];
      if (toggle_model) begin
        // The ring's step after the reseed is never held
        prpg_ctrl.step = 1'b1;
        if (toggle_fault_window == int'(window) && toggle_fault == TOGGLE_HOLD_RESEED) begin
          prpg_ctrl.hold_groups = NUM_CHAIN_GROUPS'(1);
          cause_cycle           = cycle + 1;
        end
        steps(4);
      end
    end else if (toggle_model) begin
      seq_events.window_start = 1'b1;
      seq_events.progress     = 1'b1;
      step();
      steps(4);
    end

    if (ending_fault_window == int'(window)) begin
      cause_cycle = cycle + 1;
      force u_guard.u_log.log_ending_q = 1'b1;
    end
    if (status_fault_window == int'(window)) begin
      cause_cycle        = cycle + 1;
      status_stuck_level = 1'b0;
      status_stuck_run   = !status_fault_busy;
      status_stuck_busy  = status_fault_busy;
    end

    // Unload tag of the first shift
    if (unload_valid) begin
      unload.sample = 1'b1;
      unload.tag.unload_valid = 1'b1;
      unload.tag.interval = INTERVAL_W'(plan.tag_stuck ? (unload_interval & 7) : unload_interval);
      unload.tag.pattern = PATTERN_W'(unload_pattern);
      unload.tag.pattern_first = unload_pattern == 0;
      unload.tag.pattern_last = unload_pattern == plan.patterns - 1;
      unload.tag.slot_first = 1'b1;
      unload.tag.slot_last = 1'b0;
      unload.tag.diag = rerun_interval == int'(unload_interval);
    end
    topup_slice(plan, window, 0);
    step();

    // Shifts, two cycles apart to keep the test short. The interval's
    // test-point word reaches the port at its first shift.
    for (int unsigned shift = 0; shift < shifts; shift++) begin
      occ_events.shift_pulse = 1'b1;
      seq_events.progress    = 1'b1;
      if (toggle_model) drive_ring_step(plan, window, shift);
      if (tp_time_window == int'(window) && shift == 0
          && (tp_time_fault == TP_TIME_FLUSH) && !loads) begin
        cause_cycle          = cycle + 1;
        record.tp_word       = tp_port ^ TP_GROUPS'(16'h8001);
        tp_port              = record.tp_word;
        seq_events.tp_commit = 1'b1;
      end
      if (tp_time_fault == TP_TIME_LATE && tp_time_window == int'(window) && shift == 1
          && loads && pattern == 0) begin
        cause_cycle = cycle + 1;
      end
      if (shift == 0 && loads && pattern == 0 && tp_exit_window == int'(window)) begin
        // The sequencer takes the ABORT first, halts at the commit edge and
        // shows no new word
        cmd.abort      = 1'b1;
        seq_state      = SEQ_HALT;
        tp_exit_window = -1;
        steps(8);
        return;
      end
      if (shift == 0 && loads && pattern == 0 && tp_time_fault == TP_TIME_LOST
          && tp_time_window == int'(window)) begin
        // The sequencer drops both the strobe and the new word
        if (tp_lost_pass == 0) begin
          cause_cycle   = cycle + 1;
          tp_time_fault = TP_TIME_NONE;
          steps(2);
          continue;
        end
        tp_lost_pass--;
      end
      if (shift == ((tp_time_fault == TP_TIME_LATE && tp_time_window == int'(window)) ? 1 : 0)
          && loads && pattern == 0) begin
        if (tp_commit_flip != '0) cause_cycle = cycle + 1;
        tp_port              = tp_words[record_interval] ^ tp_commit_flip;
        seq_events.tp_commit = 1'b1;
        tp_commit_flip       = '0;
      end
      step();
      if (shift + 1 < shifts) topup_slice(plan, window, shift + 1);
      step();
    end

    // Capture with the pending load of the interval's unload side, one
    // cycle in CAPTURE
    if (capture) begin
      occ_events.capture_start = 1'b1;
      if (train_fault_window == int'(window)) train_fault_armed = 1'b1;
      seq_events.progress = 1'b1;
      if (loads && pattern == 0) seq_events.pending_load = 1'b1;
      occ_state = OCC_CAPTURE;
      glitch    = tp_mode_glitch_armed;
      if (glitch) begin
        cause_cycle          = cycle + 1;
        tp_mode_forced       = 1'b1;
        tp_mode_level        = 1'b0;
        tp_mode_glitch_armed = 1'b0;
      end
      step();
      occ_state = OCC_TEST;
      if (glitch) tp_mode_forced = 1'b0;
      if (train_cut_window == int'(window)) begin
        // A cause two edges into the train, which the exit then cuts
        step();
        cause_cycle = cycle + 1;
        case (train_cut)
          FAULT_ABORT_WINDOWS: cmd.abort = 1'b1;
          FAULT_DROOP:         isol_status.droop_abort = 1'b1;
          default:             prpg_parity.parity_predicted = 1'b1;
        endcase
        step();
        isol_status.droop_abort      = 1'b0;
        prpg_parity.parity_predicted = 1'b0;
      end
    end

    // The flush is reported before the last compare arrives, as the sequencer
    // does while it drains
    if (!loads) begin
      seq_events.flush_done = flush_enable;
      step();
      if (abort_after_flush) begin
        cmd.abort = 1'b1;
        step();
      end
    end

    // Compare of the interval whose last pattern this window unloaded
    if (compares) begin
      steps(CompareLatency - 1);
      misr_sig.sig_valid = 1'b1;
      misr_sig.tag = unload.tag;
      misr_sig.tag.pattern_last = 1'b1;
      misr_sig.tag.slot_last = 1'b1;
      misr_sig.signature = signatures[plan.index_stuck?(unload_interval&7) : unload_interval];
      if (unload.tag.diag) begin
        // The re-run's signature matches, which must change no class
        rerun_compare_cycle = cycle + 1;
        rerun_interval      = -1;
      end else begin
        if (plan.mismatch[unload_interval][attempts[unload_interval] > 3 ? 3 :
                                           attempts[unload_interval]]) begin
          flip_bit                     = 6'($urandom_range(0, MISR_W - 1));
          misr_sig.signature[flip_bit] = ~misr_sig.signature[flip_bit];
        end
        last_driven_signature = misr_sig.signature;
      end
      step();
    end
    steps(DecisionWait);
    if (capture) steps(TrainWait);
  endtask

  // Whole run as the sequencer would run it
  task automatic run_plan(input plan_t plan, input fault_e fault, input stuck_e stuck,
                          input int unsigned fault_window);
    int unsigned window;
    bit          unload_valid;
    int unsigned cut_shifts;
    int unsigned last_window;
    bit          abandoned_topup;

    for (int i = 0; i < NUM_INTERVALS_MAX; i++) begin
      signatures[i] = {$urandom, $urandom};
      attempts[i]   = 0;
      if (!tp_words_given) tp_words[i] = tp_enable ? TP_GROUPS'($urandom) : '0;
      if (!stimulus_given) begin
        capture_settings[i] = random_capture();
        shares[i]           = 3'($urandom_range(0, 7));
      end
    end
    last_window = plan.intervals * plan.patterns;
    set_config(plan.intervals, plan.patterns, SHIFT_LEN_W'(plan.shift_len),
               RETRY_W'(plan.retry_limit), plan.stop_on_fail);
    cfg.diag_enable   = plan.diag_enable;
    rerun_interval    = -1;
    flush_enable      = fault != FAULT_NO_FLUSH;
    abort_after_flush = fault == FAULT_ABORT_IN_EXIT;
    clear_monitor();
    start_run();

    if (fault == FAULT_ABORT_QUIESCE || fault == FAULT_DENY) begin
      isol_status.qch_wait = 1'b1;
      steps(5);
      cause_cycle = cycle + 1;
      if (fault == FAULT_DENY) begin
        isol_status.denied = 1'b1;
      end else begin
        cmd.abort = 1'b1;
      end
      step();
      isol_status.denied = 1'b0;
      // The ports take longer than the backstop time to return to run, which
      // must not force anything because nothing was clamped
      steps(GUARD_BACKSTOP_CYCLES + 30);
      // Quiesce cancel: ports return to run, no handoff
      isol_status.qch_wait  = 1'b0;
      isol_status.cancelled = 1'b1;
      steps(4);
      isol_status.cancelled = 1'b0;
      seq_events.run_active = 1'b0;
      seq_state             = SEQ_IDLE;
      isol_state            = ISOL_IDLE;
      steps(6);
      return;
    end

    quiesce(8);
    window       = 0;
    unload_valid = 1'b0;
    forever begin
      if (fault != FAULT_NONE && window == fault_window && !exit_seen) begin
        cause_cycle = cycle + 1;
        case (fault)
          FAULT_ABORT_WINDOWS: cmd.abort = 1'b1;
          FAULT_DROOP:         isol_status.droop_abort = 1'b1;
          FAULT_PHASE:         occ_events.phase_error = 1'b1;
          FAULT_CONFIG:        cfg_inv.pattern_last[0] = ~cfg_inv.pattern_last[0];
          FAULT_ABORT_AND_PARITY: begin
            cmd.abort                    = 1'b1;
            prpg_parity.parity_predicted = 1'b1;
          end
          FAULT_TP_FLIP: begin
            tp_port[TP_GROUPS-1] = ~tp_port[TP_GROUPS-1];
          end
          FAULT_TP_STALE: begin
            // The port shows a word before this run has committed one
            tp_port = tp_words[plan.intervals-1] | TP_GROUPS'(1);
          end
          FAULT_TP_MODE_LOW: begin
            // Stuck at 0 in TEST for the rest of the run
            tp_mode_forced = 1'b1;
            tp_mode_level  = 1'b0;
          end
          default:             ;
        endcase
        if (fault == FAULT_TP_WRONG_COMMIT) begin
          // The commit of this window takes a word that differs from the record
          tp_commit_flip = TP_GROUPS'(1) << $urandom_range(0, TP_GROUPS - 1);
        end else if (fault == FAULT_TP_MODE_GLITCH) begin
          // One cycle low in this window's capture cycle
          tp_mode_glitch_armed = 1'b1;
        end else begin
          step();
        end
        isol_status.droop_abort      = 1'b0;
        occ_events.phase_error       = 1'b0;
        prpg_parity.parity_predicted = 1'b0;
      end
      if (abort_in_rerun && rerun_interval >= 0 && !exit_seen
          && window == rerun_interval * plan.patterns + 1) begin
        cause_cycle = cycle + 1;
        cmd.abort   = 1'b1;
        step();
      end
      if (fault == FAULT_EXTRA_WINDOW && window == fault_window) begin
        // One pattern too many in the interval, with full shifts and capture
        cause_cycle = cycle + 1;
        for (int unsigned shift = 0; shift < plan.shift_len; shift++) begin
          occ_events.shift_pulse = 1'b1;
          seq_events.progress    = 1'b1;
          steps(2);
        end
        occ_events.capture_start = 1'b1;
        steps(4 + TrainWait);
      end
      if (fault == FAULT_RUNAWAY_SHIFT && window == fault_window) begin
        // A window whose shift counter never reaches its last value
        for (int unsigned shift = 0; shift < 4 * plan.shift_len + 8 && !exit_seen; shift++) begin
          if (shift == plan.shift_len) cause_cycle = cycle + 1;
          occ_events.shift_pulse = 1'b1;
          seq_events.progress    = 1'b1;
          steps(2);
        end
      end
      if (fault == FAULT_NO_PULSES && window == fault_window) begin
        // The sequencer keeps reporting progress, but no pulse is issued
        for (int unsigned slot = 0; slot < GUARD_PULSE_CYCLES / 2 && !exit_seen; slot++) begin
          if (slot == 0) cause_cycle = cycle + 1;
          seq_events.progress = 1'b1;
          steps(4);
        end
      end
      if (fault == FAULT_RUNAWAY_CAPTURE && window == fault_window) begin
        // An interval whose pattern counter never reaches its last value
        for (int unsigned extra = 0; extra < 2 * plan.patterns + 2 && !exit_seen; extra++) begin
          for (int unsigned shift = 0; shift < plan.shift_len; shift++) begin
            occ_events.shift_pulse = 1'b1;
            seq_events.progress    = 1'b1;
            steps(2);
          end
          occ_events.capture_start = 1'b1;
          seq_events.progress      = 1'b1;
          step();
          steps(4 + TrainWait);
        end
      end
      if (fault == FAULT_SHORT_WINDOW && window == fault_window) begin
        cause_cycle = cycle + 1;
        run_window(plan, window, unload_valid, plan.shift_len - 1, window < last_window);
      end else begin
        run_window(
            plan, window, unload_valid, plan.shift_len,
            window < last_window && !(fault == FAULT_MISSING_CAPTURE && window == fault_window));
      end
      toggle_after_retry = 1'b0;
      if (exit_seen && stuck != STUCK_SEQ) break;
      if (retry_seen) begin
        retry_seen = 1'b0;
        if (retry_interval_seen >= plan.intervals) begin
          report_error($sformatf("retry of interval %0d", retry_interval_seen));
          break;
        end
        if (rerun_ordered) begin
          rerun_ordered  = 1'b0;
          rerun_interval = int'(retry_interval_seen);
        end else begin
          attempts[retry_interval_seen]++;
        end
        // Window cut short at a slot boundary, then the retry's first window
        cut_shifts = $urandom_range(0, plan.shift_len - 1);
        if (tp_time_fault == TP_TIME_ABANDONED && cut_shifts == 0) cut_shifts = 1;
        // The abandoned window injects its slices only while it stays in the
        // interval whose record was committed last
        abandoned_topup = topup_model && (window + 1) % plan.patterns != 0;
        if (abandoned_topup && cut_shifts > 0) begin
          topup_slice(plan, window + 1, 0);
          step();
        end
        for (int unsigned shift = 0; shift < cut_shifts; shift++) begin
          occ_events.shift_pulse = 1'b1;
          seq_events.progress    = 1'b1;
          if (tp_time_fault == TP_TIME_ABANDONED && shift == 0) begin
            // The retried interval's word, shown at a shift of the abandoned
            // window instead of the retry's first shift
            tp_time_fault        = TP_TIME_NONE;
            cause_cycle          = cycle + 1;
            record.tp_word       = tp_words[retry_interval_seen];
            tp_port              = record.tp_word;
            seq_events.tp_commit = 1'b1;
          end
          step();
          if (abandoned_topup && shift + 1 < cut_shifts) topup_slice(plan, window + 1, shift + 1);
          step();
        end
        if (abort_before_retry_start) begin
          cmd.abort = 1'b1;
          step();
        end
        // The unpacker drops its word at the restart
        if (topup_model) begin
          decomp_stream.flush = 1'b1;
          step();
        end
        seq_events.retry_start = 1'b1;
        step();
        // With one-shift windows of one pattern the abandoned window still
        // unloads the next interval, and its compare arrives after the start
        if (abandoned_compare && retry_interval_seen + 1 < plan.intervals) begin
          steps(3);
          misr_sig.sig_valid         = 1'b1;
          misr_sig.signature         = {$urandom, $urandom};
          misr_sig.tag               = '0;
          misr_sig.tag.unload_valid  = 1'b1;
          misr_sig.tag.interval      = INTERVAL_W'(retry_interval_seen + 1);
          misr_sig.tag.pattern       = PATTERN_W'(plan.patterns - 1);
          misr_sig.tag.pattern_first = plan.patterns == 1;
          misr_sig.tag.pattern_last  = 1'b1;
          misr_sig.tag.slot_first    = 1'b1;
          misr_sig.tag.slot_last     = 1'b1;
          step();
        end
        window             = retry_interval_seen * plan.patterns;
        unload_valid       = 1'b0;
        toggle_after_retry = 1'b1;
        continue;
      end
      if (stop_seen && stuck != STUCK_SEQ) break;
      if (window == last_window) break;
      if (fault == FAULT_EARLY_END && window == fault_window) break;
      window++;
      unload_valid = 1'b1;
    end
    exit_sequence(stuck, fault == FAULT_WAKE_TIMEOUT);
    cfg_inv              = ~cfg.len;
    tp_mode_forced       = 1'b0;
    tp_mode_glitch_armed = 1'b0;
  endtask

  // Log checks
  task automatic check_log(input string name, input expect_t expected,
                           input bit [CAUSE_W-1:0] cause_care);
    expect_true(guard_log.result == expected.result, $sformatf(
                "%s: result %0d, expected %0d", name, guard_log.result, expected.result));
    expect_true((guard_log.cause & cause_care) == (expected.cause & cause_care), $sformatf(
                "%s: cause 0x%08h, expected 0x%08h under 0x%08h",
                name,
                guard_log.cause,
                expected.cause,
                cause_care
                ));
    expect_true(guard_log.error == expected.error, $sformatf("%s: log error bit", name));
    expect_true(safe_err_p == expected.error && safe_err_n == !expected.error, $sformatf(
                "%s: error pair (%0b, %0b)", name, safe_err_p, safe_err_n));
    expect_true(!pair_bad_seen, $sformatf("%s: error pair was not complementary", name));
  endtask

  task automatic check_classes(input string name, input expect_t expected);
    for (int i = 0; i < NUM_INTERVALS_MAX; i++) begin
      expect_true(guard_log.interval_class[i] == expected.interval_class[i], $sformatf(
                  "%s: interval %0d class %0d, expected %0d",
                  name,
                  i,
                  guard_log.interval_class[i],
                  expected.interval_class[i]
                  ));
      expect_true(guard_log.interval_retries[i] == expected.retries[i], $sformatf(
                  "%s: interval %0d retries %0d, expected %0d",
                  name,
                  i,
                  guard_log.interval_retries[i],
                  expected.retries[i]
                  ));
    end
    expect_true(retry_strobes == expected.retries_total, $sformatf(
                "%s: %0d retries ordered, expected %0d", name, retry_strobes, expected.retries_total
                ));
    expect_true(rerun_strobes == expected.reruns_total, $sformatf(
                "%s: %0d re-runs ordered, expected %0d", name, rerun_strobes, expected.reruns_total
                ));
    expect_true(no_table_seen == expected.no_table, $sformatf(
                "%s: no-table intervals %h, expected %h", name, no_table_seen, expected.no_table));
    if (expected.last_compared >= 0) begin
      expect_true(guard_log.signature == last_driven_signature, $sformatf(
                  "%s: logged signature", name));
    end
    expect_true(stop_seen == (expected.result == RESULT_FAIL && cfg.stop_on_fail), $sformatf(
                "%s: stop %0b", name, stop_seen));
  endtask

  // A low-toggle or train error holds until rst_n, so LOG_CLEAR logs its
  // cause again outside the run, and the pair must not read (0, 1) in any
  // cycle after the clear
  int sticky_cause = -1;

  task automatic clear_log();
    step();
    pair_clear_seen = 1'b0;
    cmd.log_clear   = 1'b1;
    step();
    step();
    if (sticky_cause >= 0) begin
      steps(2);
      expect_true(
          guard_log.result == RESULT_BIST_FAULT && guard_log.cause == CAUSE_W'(1) << sticky_cause
                  && safe_err_p && !safe_err_n && guard_log.error && !pair_clear_seen,
          $sformatf(
          "log clear keeps cause %0d: result %0d cause 0x%08h, pair cleared for a cycle %0b",
          sticky_cause,
          guard_log.result,
          guard_log.cause,
          pair_clear_seen
          ));
      clear_monitor();
      return;
    end
    expect_true(guard_log.result == RESULT_NONE && guard_log.cause == '0,
                "log clear leaves the log empty");
    expect_true(safe_err_p == 1'b0 && safe_err_n == 1'b1, "log clear leaves the pair at (0, 1)");
    expect_true(
        guard_log.signature == '0 && guard_log.interval_class == '0
                && guard_log.interval_retries == '0 && !guard_log.error,
        "log clear leaves classes, retries and signature at zero");
    clear_monitor();
  endtask

  // A tp_en change at an edge that is not allowed keeps cause 19 until rst_n,
  // so LOG_CLEAR logs it again and only the reset clears it
  task automatic clear_held_test_point();
    sticky_cause = CAUSE_TEST_POINT;
    clear_log();
    sticky_cause = -1;
    apply_reset(3);
    expect_true(
        guard_log.result == RESULT_NONE && guard_log.cause == '0 && !safe_err_p && safe_err_n,
        "rst_n clears the held test-point cause");
  endtask

  function automatic plan_t clean_plan(input int unsigned intervals, input int unsigned patterns,
                                       input int unsigned shift_len);
    plan_t plan;
    plan.intervals    = intervals;
    plan.patterns     = patterns;
    plan.shift_len    = shift_len;
    plan.retry_limit  = 0;
    plan.stop_on_fail = 1'b0;
    plan.index_stuck  = 1'b0;
    plan.tag_stuck    = 1'b0;
    plan.diag_enable  = 1'b0;
    plan.no_table     = '0;
    for (int i = 0; i < NUM_INTERVALS_MAX; i++) plan.mismatch[i] = '0;
    return plan;
  endfunction

  // Plan run with the reference classification and an end check
  task automatic run_and_check(input string name, input plan_t plan);
    expect_t expected;
    expected = classify(plan);
    run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
    check_log(name, expected, '1);
    check_classes(name, expected);
    expect_true(!exit_seen, $sformatf("%s: no exit_run in a run without a cause", name));
    expect_true(!force_seen, $sformatf("%s: no forced safe state", name));
    expect_true(!lock_differs_seen && !lock_open_seen, $sformatf(
                "%s: run lock differs from the running code", name));
    clear_log();
  endtask

  // Early end with an expected result and cause bits
  task automatic run_fault(input string name, input plan_t plan, input fault_e fault,
                           input int unsigned fault_window, input result_e result,
                           input bit [CAUSE_W-1:0] causes, input bit exit_expected);
    expect_t expected;
    expected        = classify(plan);
    expected.result = result;
    expected.cause  = causes;
    expected.error  = 1'b1;
    run_plan(plan, fault, STUCK_NONE, fault_window);
    check_log(name, expected, '1);
    expect_true(exit_seen == exit_expected, $sformatf("%s: exit_run %0b", name, exit_seen));
    if (exit_expected && exit_seen && fault != FAULT_NONE && fault != FAULT_EARLY_END
        && fault != FAULT_SHORT_WINDOW && fault != FAULT_MISSING_CAPTURE
        && fault != FAULT_EXTRA_WINDOW && fault != FAULT_WAKE_TIMEOUT
        && fault != FAULT_RUNAWAY_CAPTURE && fault != FAULT_NO_PULSES) begin
      expect_true(exit_cycle - cause_cycle <= ExitLatencyMax, $sformatf(
                  "%s: exit_run %0d cycles after the cause", name, exit_cycle - cause_cycle));
    end
    expect_true(!force_seen, $sformatf("%s: no forced safe state", name));
    if (fault inside {FAULT_TP_FLIP, FAULT_TP_STALE}) clear_held_test_point();
    else clear_log();
  endtask

  // Watchdog on one wait, exactly at the limit and one cycle over it
  typedef enum int {
    WAIT_QCH,
    WAIT_OTP,
    WAIT_ACK,
    WAIT_PROGRESS
  } wait_e;

  task automatic set_wait(input wait_e which, input bit level);
    case (which)
      WAIT_QCH: isol_status.qch_wait = level;
      WAIT_OTP: store_status.otp_wait = level;
      WAIT_ACK: isol_status.ack_wait = level;
      default:  ;
    endcase
  endtask

  task automatic watchdog_case(input string name, input wait_e which, input int unsigned limit,
                               input int unsigned cause_bit);
    longint unsigned wait_start;
    set_config(2, 2, 4, 0, 1'b0);
    case (which)
      WAIT_QCH: cfg.wdog_qch = WDOG_W'(limit);
      WAIT_OTP: cfg.wdog_otp = WDOG_W'(limit);
      WAIT_ACK: cfg.wdog_reset = WDOG_W'(limit);
      default:  cfg.wdog_progress = WDOG_W'(limit);
    endcase
    clear_monitor();
    start_run();
    if (which == WAIT_PROGRESS) begin
      // A droop pause holds the progress timer, then progress strobes that
      // leave exactly the limit between them keep it quiet
      isol_status.pause = 1'b1;
      steps(2 * limit);
      isol_status.pause   = 1'b0;
      seq_events.progress = 1'b1;
      step();
      steps(limit);
      seq_events.progress = 1'b1;
      step();
      steps(limit);
      seq_events.progress = 1'b1;
      step();
    end else begin
      // A wait of exactly the limit passes
      set_wait(which, 1'b1);
      steps(limit);
      set_wait(which, 1'b0);
    end
    steps(8);
    expect_true(!exit_seen && guard_log.cause == '0, $sformatf(
                "%s: a wait of %0d cycles is within the limit", name, limit));
    // The restarted wait runs one cycle over
    if (which == WAIT_PROGRESS) begin
      seq_events.progress = 1'b1;
      step();
    end
    wait_start = cycle + 1;
    set_wait(which, 1'b1);
    steps(limit + 1);
    set_wait(which, 1'b0);
    steps(int'(ExitLatencyMax));
    $display("%s: exit_run seen %0d cycles after the last cycle within the limit", name,
             exit_cycle - (wait_start + longint'(limit)));
    expect_true(exit_seen && guard_log.cause[cause_bit], $sformatf(
                "%s: a wait of %0d cycles times out", name, limit + 1));
    expect_true(exit_seen && exit_cycle - (wait_start + longint'(limit)) <= ExitLatencyMax,
                $sformatf(
                "%s: exit_run %0d cycles after the wait passed the limit",
                name,
                exit_cycle - (wait_start + longint'(limit))
                ));
    expect_true((guard_log.cause & ~(CAUSE_W'(1) << cause_bit)) == '0, $sformatf(
                "%s: only the timeout cause, 0x%08h", name, guard_log.cause));
    expect_true(guard_seq.qch_timeout == (which == WAIT_QCH), $sformatf(
                "%s: qch_timeout %0b", name, guard_seq.qch_timeout));
    if (which == WAIT_QCH) begin
      // The Q-channel timeout exits through the handoff
      isol_status.all_accepted = 1'b1;
    end
    exit_sequence(STUCK_NONE);
    expect_true(guard_log.result == RESULT_BIST_FAULT, $sformatf("%s: result", name));
    expect_true(!force_seen, $sformatf("%s: the handoff came, no forced safe state", name));
    clear_log();
  endtask

  // Progress watchdog against the waits that have their own limit
  // Those waits hold the count without clearing it, so a stall that an OTP
  // read splits in two times out at the sum of its two parts.
  task automatic progress_split_case(input int unsigned limit, input int unsigned stall_first,
                                     input bit over);
    int unsigned stall_second;
    stall_second = limit - stall_first + (over ? 1 : 0);
    set_config(2, 2, 4, 0, 1'b0);
    cfg.wdog_progress = WDOG_W'(limit);
    clear_monitor();
    start_run();
    seq_events.progress = 1'b1;
    step();
    steps(stall_first);
    store_status.otp_issue = 1'b1;
    store_status.otp_wait  = 1'b1;
    step();
    store_status.otp_issue = 1'b0;
    steps(int'(cfg.wdog_otp) - 1);
    store_status.otp_wait = 1'b0;
    steps(stall_second);
    if (!over) begin
      seq_events.progress = 1'b1;
      step();
    end
    steps(int'(ExitLatencyMax) + 2);
    if (over) begin
      expect_true(exit_seen && guard_log.cause == (CAUSE_W'(1) << CAUSE_TIMEOUT_PROGRESS),
                  $sformatf(
                  "progress stall of %0d + %0d cycles around an OTP read times out, cause 0x%08h",
                  stall_first,
                  stall_second,
                  guard_log.cause
                  ));
    end else begin
      expect_true(!exit_seen && guard_log.cause == '0, $sformatf(
                  "progress stall of %0d + %0d cycles around an OTP read is within %0d",
                  stall_first,
                  stall_second,
                  limit
                  ));
    end
    apply_reset(3);
  endtask

  // A window that waits for its override entries and diagnostic word behind
  // a slow OTP: many reads, each answered just within WDOG_OTP, with one idle
  // cycle between reads, and no shift until the last word is in
  task automatic progress_slow_otp_case();
    set_config(2, 2, 4, 0, 1'b0);
    cfg.wdog_progress = 16'd45;
    cfg.wdog_otp      = 16'd150;
    clear_monitor();
    start_run();
    seq_events.progress = 1'b1;
    step();
    for (int unsigned read = 0; read < 28; read++) begin
      store_status.otp_issue = 1'b1;
      store_status.otp_wait  = 1'b1;
      step();
      store_status.otp_issue = 1'b0;
      steps(int'(cfg.wdog_otp) - 1);
      store_status.otp_wait = 1'b0;
      step();
    end
    seq_events.progress = 1'b1;
    step();
    steps(8);
    expect_true(!exit_seen && guard_log.cause == '0, $sformatf(
                "slow OTP behind a waiting window: no timeout, cause 0x%08h", guard_log.cause));
    apply_reset(3);
  endtask

  // Sync and warm-up slots of a manufacturing run shift nothing, and their
  // progress strobe, one per four-cycle slot, keeps a tight limit quiet
  task automatic progress_mfg_slots_case();
    set_config(2, 2, 4, 0, 1'b0);
    cfg.len.mode      = MODE_MFG;
    cfg_inv           = ~cfg.len;
    cfg.wdog_progress = 16'd4;
    clear_monitor();
    start_run();
    quiesce(4);
    for (int unsigned slot = 0; slot < 16; slot++) begin
      seq_events.progress = 1'b1;
      steps(4);
    end
    expect_true(
        !exit_seen && guard_log.cause == '0, $sformatf(
        "manufacturing sync and warm-up slots: no progress timeout, cause 0x%08h", guard_log.cause
        ));
    steps(8);
    expect_true(exit_seen && guard_log.cause[CAUSE_TIMEOUT_PROGRESS],
                "manufacturing slots: the limit still fires once the strobes stop");
    apply_reset(3);
  endtask

  // A fault outside a run is logged and nothing else happens
  task automatic idle_fault_case(input string name, input int unsigned cause_bit);
    clear_monitor();
    step();
    case (cause_bit)
      CAUSE_ONEHOT:            ;
      CAUSE_PRPG_PARITY:       prpg_parity.parity_actual = 1'b1;
      CAUSE_MISR_PARITY:       misr_sig.parity_error = 1'b1;
      CAUSE_CLKB_PHASE:        occ_events.phase_error = 1'b1;
      CAUSE_OTP_UNCORRECTABLE: store_status.uncorrectable = 1'b1;
      CAUSE_OTP_HEADER:        store_status.bad_header = 1'b1;
      CAUSE_RECORD_INDEX:      store_status.index_error = 1'b1;
      CAUSE_CONFIG_PAIR:       cfg_inv.shift_len[3] = ~cfg_inv.shift_len[3];
      CAUSE_TEST_POINT:        tp_port = TP_GROUPS'(16'h0100);
      default:                 ;
    endcase
    step();
    tp_port                    = '0;
    prpg_parity.parity_actual  = 1'b0;
    misr_sig.parity_error      = 1'b0;
    occ_events.phase_error     = 1'b0;
    store_status.uncorrectable = 1'b0;
    store_status.bad_header    = 1'b0;
    store_status.index_error   = 1'b0;
    cfg_inv                    = ~cfg.len;
    seq_state                  = SEQ_IDLE;
    occ_state                  = OCC_FUNCTIONAL;
    isol_state                 = ISOL_IDLE;
    store_state                = STORE_IDLE;
    steps(8);
    expect_true(guard_log.result == RESULT_BIST_FAULT, $sformatf(
                "%s: result %0d", name, guard_log.result));
    expect_true(guard_log.cause == (CAUSE_W'(1) << cause_bit), $sformatf(
                "%s: cause 0x%08h", name, guard_log.cause));
    expect_true(safe_err_p && !safe_err_n && guard_log.error, $sformatf("%s: error set", name));
    expect_true(!exit_seen && !force_seen, $sformatf("%s: no exit and no forced state", name));
    steps(int'(HandoffBound));
    expect_true(!force_seen, $sformatf("%s: no forced state later either", name));
    // The word set and dropped outside the windows changed the port twice
    if (cause_bit == CAUSE_TEST_POINT) clear_held_test_point();
    else clear_log();
  endtask

  // Signature faults with a forced internal node
  typedef enum int {
    FORCE_TREE_A_EQUAL,
    FORCE_TREE_A_UNEQUAL,
    FORCE_TREE_B_MATCH,
    FORCE_TREE_B_MISMATCH,
    FORCE_PATH_A_PASS,
    FORCE_PATH_B_PASS
  } force_e;

  task automatic apply_force(input force_e node);
    case (node)
      FORCE_TREE_A_EQUAL:    force u_guard.u_compare.tree_a_equal = 1'b1;
      FORCE_TREE_A_UNEQUAL:  force u_guard.u_compare.tree_a_equal = 1'b0;
      FORCE_TREE_B_MATCH:    force u_guard.u_compare.tree_b_mismatch = 1'b0;
      FORCE_TREE_B_MISMATCH: force u_guard.u_compare.tree_b_mismatch = 1'b1;
      FORCE_PATH_A_PASS:     force u_guard.u_log.path_a_fail = 1'b0;
      default:               force u_guard.u_log.path_b_fail = 1'b0;
    endcase
  endtask

  task automatic release_force();
    release u_guard.u_compare.tree_a_equal;
    release u_guard.u_compare.tree_b_mismatch;
    release u_guard.u_log.path_a_fail;
    release u_guard.u_log.path_b_fail;
  endtask

  task automatic forced_node_case(input string name, input force_e node, input bit mismatch);
    plan_t plan;
    plan = clean_plan(2, 2, 3);
    if (mismatch) plan.mismatch[0] = 4'b0001;
    apply_force(node);
    run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
    release_force();
    expect_true(guard_log.result == RESULT_FAIL || guard_log.result == RESULT_BIST_FAULT, $sformatf(
                "%s: result %0d is not fail or BIST fault", name, guard_log.result));
    expect_true(guard_log.cause[CAUSE_RAILS], $sformatf("%s: rails disagree", name));
    expect_true(safe_err_p && !safe_err_n, $sformatf("%s: error pair set", name));
    clear_log();
  endtask

  // The safe state reads as a final result with cause 14 and the error set,
  // and LOG_CLEAR changes none of it until rst_n
  task automatic expect_safe_log(input string name, input bit started = 1'b1);
    result_e               result;
    bit      [CAUSE_W-1:0] cause;
    result = guard_log.result;
    cause  = guard_log.cause;
    expect_true(guard_log.safe_hold == started, $sformatf(
                "%s: safe_hold %0b in the safe state", name, guard_log.safe_hold));
    expect_true(result == RESULT_BIST_FAULT || result == RESULT_ABORTED, $sformatf(
                "%s: result %0d in the safe state", name, result));
    expect_true(cause[CAUSE_COUNT] && !cause[CAUSE_RUN_RECORD], $sformatf(
                "%s: cause 0x%08h in the safe state", name, cause));
    expect_true(guard_log.run_lock, $sformatf("%s: run lock in the safe state", name));
    expect_true(safe_err_p && !safe_err_n && guard_log.error, $sformatf(
                "%s: error set in the safe state", name));
    step();
    cmd.log_clear = 1'b1;
    for (int unsigned wait_cycle = 0; wait_cycle < 3; wait_cycle++) begin
      step();
      expect_true(safe_err_p && !safe_err_n, $sformatf(
                  "%s: error pair (%0b, %0b) after a log clear", name, safe_err_p, safe_err_n));
    end
    expect_true(guard_force.force_safe, $sformatf("%s: log clear keeps the safe state", name));
    expect_true(
        guard_log.result == result && guard_log.cause == cause, $sformatf(
        "%s: log clear changed result %0d cause 0x%08h", name, guard_log.result, guard_log.cause));
    expect_true(guard_log.safe_hold == started, $sformatf(
                "%s: safe_hold %0b after a log clear", name, guard_log.safe_hold));
    expect_true(safe_err_p && !safe_err_n && guard_log.error && !pair_bad_seen, $sformatf(
                "%s: log clear changed the error pair", name));
  endtask

  // Backstop with isolation or sequencer stuck
  task automatic backstop_case(input string name, input stuck_e stuck, input fault_e fault);
    plan_t plan;
    plan = clean_plan(4, 2, 3);
    run_plan(plan, fault, stuck, 2);
    expect_true(force_seen, $sformatf("%s: safe state forced", name));
    $display("%s: force_safe seen %0d cycles after the cause", name, force_cycle - cause_cycle);
    // uvl_isol takes force_safe into its output flops, one more edge to rh_req
    expect_true(force_seen && force_cycle - cause_cycle + 1 <= HandoffBound, $sformatf(
                "%s: rh_req forced %0d cycles after the cause", name, force_cycle - cause_cycle + 1
                ));
    expect_true(force_seen && force_cycle - cause_cycle >= longint'(GUARD_BACKSTOP_CYCLES),
                $sformatf("%s: forced after only %0d cycles", name, force_cycle - cause_cycle));
    steps(50);
    expect_true(guard_force.force_safe && guard_force.hold_quiesce, $sformatf(
                "%s: safe state held", name));
    expect_safe_log(name);
    apply_reset(3);
    step();
    expect_true(!guard_force.force_safe && !guard_force.hold_quiesce, $sformatf(
                "%s: rst_n releases the safe state", name));
  endtask

  // A partition clamped while the log sees no run, which only a broken
  // sequencer can leave, reaches the safe state through the backstop
  task automatic clamped_without_run_case();
    int unsigned waited;
    apply_reset(3);
    step();
    isol_status.busy         = 1'b1;
    isol_status.all_accepted = 1'b1;
    isol_state               = ISOL_ACTIVE;
    waited                   = 0;
    while (!guard_force.force_safe && waited < GUARD_BACKSTOP_CYCLES + 8) begin
      step();
      waited++;
    end
    expect_true(guard_force.force_safe, "clamped without a run: safe state forced");
    expect_true(waited >= GUARD_BACKSTOP_CYCLES, $sformatf(
                "clamped without a run: forced after only %0d cycles", waited));
    steps(4);
    expect_safe_log("clamped without a run", 1'b0);
    expect_true(guard_log.cause == (CAUSE_W'(1) << CAUSE_COUNT), $sformatf(
                "clamped without a run: cause 0x%08h", guard_log.cause));
    apply_reset(3);
    step();
    expect_true(!guard_force.force_safe, "clamped without a run: rst_n releases the safe state");
  endtask

  // Test-point word in the safe state
  // A BIST fault that neither the sequencer nor uvl_isol answers leaves both
  // in their window states until the backstop forces the safe state. The
  // sequencer's own flop drops the word one edge after force_safe, which must
  // pass, while a port that keeps the word must be cause 19 even though the
  // window states are still shown.
  task automatic tp_safe_case(input string name, input bit port_follows);
    logic        [TP_GROUPS-1:0] word;
    int unsigned                 waited;
    set_config(4, 2, 3, 0, 1'b0);
    clear_monitor();
    word = TP_GROUPS'($urandom) | TP_GROUPS'(1);
    start_run();
    quiesce(8);
    record.index            = '0;
    record.tp_word          = word;
    seq_events.load_commit  = 1'b1;
    seq_events.window_start = 1'b1;
    seq_events.progress     = 1'b1;
    step();
    tp_port                = word;
    seq_events.tp_commit   = 1'b1;
    occ_events.shift_pulse = 1'b1;
    seq_events.progress    = 1'b1;
    steps(6);
    occ_events.phase_error = 1'b1;
    step();
    occ_events.phase_error = 1'b0;
    waited                 = 0;
    while (!guard_force.force_safe && waited < GUARD_BACKSTOP_CYCLES + 20) begin
      step();
      waited++;
    end
    expect_true(guard_force.force_safe, $sformatf("%s: safe state forced", name));
    step();
    if (port_follows) tp_port = '0;
    steps(8);
    expect_true(guard_log.cause[CAUSE_CLKB_PHASE] && guard_log.cause[CAUSE_COUNT], $sformatf(
                "%s: cause 0x%08h lacks the fault or the safe state", name, guard_log.cause));
    expect_true(guard_log.cause[CAUSE_TEST_POINT] == !port_follows, $sformatf(
                "%s: test-point cause %0b", name, guard_log.cause[CAUSE_TEST_POINT]));
    expect_true(guard_log.result == RESULT_BIST_FAULT && safe_err_p && !safe_err_n, $sformatf(
                "%s: result %0d pair (%0b, %0b)", name, guard_log.result, safe_err_p, safe_err_n));
    tp_port = '0;
    apply_reset(3);
  endtask

  // tp_mode high while the clocks are functional and no run is active, held
  // or for one cycle. It is logged with no exit and no forced state, and the
  // result it leaves is what makes STATUS.START_BLOCKED refuse a START. A
  // held fault comes back after LOG_CLEAR, a glitch does not.
  task automatic tp_mode_idle_case(input string name, input bit held);
    clear_monitor();
    step();
    occ_state      = OCC_FUNCTIONAL;
    tp_mode_forced = 1'b1;
    tp_mode_level  = 1'b1;
    step();
    if (!held) tp_mode_forced = 1'b0;
    steps(8);
    expect_true(guard_log.result == RESULT_BIST_FAULT, $sformatf(
                "%s: result %0d", name, guard_log.result));
    expect_true(guard_log.cause == (CAUSE_W'(1) << CAUSE_TEST_POINT), $sformatf(
                "%s: cause 0x%08h", name, guard_log.cause));
    expect_true(safe_err_p && !safe_err_n && guard_log.error, $sformatf("%s: error set", name));
    steps(int'(HandoffBound));
    expect_true(!exit_seen && !force_seen, $sformatf("%s: no exit and no forced state", name));
    expect_true(guard_log.result != RESULT_NONE, $sformatf("%s: START still blocked", name));

    step();
    cmd.log_clear = 1'b1;
    steps(8);
    expect_true((guard_log.result == RESULT_BIST_FAULT) == held, $sformatf(
                "%s: result %0d after LOG_CLEAR", name, guard_log.result));
    expect_true(guard_log.cause[CAUSE_TEST_POINT] == held, $sformatf(
                "%s: cause 0x%08h after LOG_CLEAR", name, guard_log.cause));
    tp_mode_forced = 1'b0;
    steps(4);
    clear_log();
  endtask

  // Manufacturing run: no records, no compares, complete without error
  // The run has I*P + 1 windows of L shifts after its sync and warm-up slots,
  // which carry progress but no shift. Signatures with pattern_last are driven
  // anyway, with RETRY_LIMIT, DIAG_EN and STOP_ON_FAIL set, and must change
  // nothing. A window too many or too few is a count fault.
  typedef enum int {
    MFG_CLEAN,
    MFG_EXTRA_WINDOW,
    MFG_MISSING_WINDOW,
    MFG_SHORT_FLUSH,
    MFG_TP_MISMATCH,
    MFG_TOGGLE_HOLD,
    MFG_TRAIN_EXTRA,
    MFG_TP_LATE,
    MFG_TP_LOST
  } mfg_fault_e;

  task automatic manufacturing_case(input string name, input int unsigned intervals,
                                    input int unsigned patterns, input int unsigned shift_len,
                                    input mfg_fault_e fault);
    int unsigned               windows;
    int unsigned               window_shifts;
    bit                        fault_expected;
    logic        [CAUSE_W-1:0] fault_cause;
    windows = intervals * patterns + 1;
    if (fault == MFG_EXTRA_WINDOW) windows++;
    if (fault == MFG_MISSING_WINDOW) windows--;
    fault_expected = fault != MFG_CLEAN;
    fault_cause = CAUSE_W'(1) << ((fault inside {MFG_TP_MISMATCH, MFG_TP_LATE, MFG_TP_LOST}) ? CAUSE_TEST_POINT
                                : fault == MFG_TOGGLE_HOLD ? CAUSE_CONFIG_PAIR : CAUSE_COUNT);
    set_config(intervals, patterns, SHIFT_LEN_W'(shift_len), 3, 1'b1);
    tp_register     = tp_enable ? (TP_GROUPS'($urandom) | TP_GROUPS'(1)) : '0;
    cfg.len.mode    = MODE_MFG;
    cfg.diag_enable = 1'b1;
    cfg.capture     = random_capture();
    cfg_inv         = ~cfg.len;
    clear_monitor();
    start_run();
    quiesce(4);

    // Sync and warm-up slots
    for (int unsigned slot = 0; slot < 16; slot++) begin
      seq_events.progress = 1'b1;
      steps(4);
    end

    for (int unsigned window = 0; window < windows; window++) begin
      window_shifts = shift_len;
      if (fault == MFG_SHORT_FLUSH && window == windows - 1) window_shifts = shift_len - 1;
      if (toggle_model) begin
        seq_events.window_start = 1'b1;
        seq_events.progress     = 1'b1;
        step();
        steps(4);
      end
      for (int unsigned shift = 0; shift < window_shifts; shift++) begin
        occ_events.shift_pulse = 1'b1;
        seq_events.progress    = 1'b1;
        prpg_ctrl.step         = toggle_model;
        if (fault == MFG_TOGGLE_HOLD && window == 1 && shift == 0) begin
          prpg_ctrl.hold_groups = NUM_CHAIN_GROUPS'(1) << $urandom_range(0, NUM_CHAIN_GROUPS - 1);
        end
        // TP_ENABLE is committed at every interval's first shift, and the
        // mismatch fault commits a word with one bit changed in interval 1
        // The lost fault drops the first commit, strobe and word
        if (tp_enable && shift == ((fault == MFG_TP_LATE && window == 0) ? 1 : 0)
            && window % patterns == 0 && window < intervals * patterns
            && !(fault == MFG_TP_LOST && window == 0))
        begin
          tp_port = tp_register;
          if (fault == MFG_TP_MISMATCH && window == patterns) tp_port[3] = ~tp_port[3];
          seq_events.tp_commit = 1'b1;
        end
        steps(2);
      end
      if (window < windows - 1) begin
        occ_events.capture_start = 1'b1;
        seq_events.progress      = 1'b1;
        if (fault == MFG_TRAIN_EXTRA && window == 1) begin
          train_fault       = TRAIN_EXTRA_A;
          train_fault_armed = 1'b1;
        end
      end
      step();
      if (window > 0) begin
        misr_sig.sig_valid         = 1'b1;
        misr_sig.signature         = {$urandom, $urandom};
        misr_sig.tag               = '0;
        misr_sig.tag.unload_valid  = 1'b1;
        misr_sig.tag.interval      = INTERVAL_W'((window - 1) / patterns);
        misr_sig.tag.pattern       = PATTERN_W'((window - 1) % patterns);
        misr_sig.tag.pattern_first = (window - 1) % patterns == 0;
        misr_sig.tag.pattern_last  = 1'b1;
        misr_sig.tag.slot_first    = 1'b1;
        misr_sig.tag.slot_last     = 1'b1;
      end
      steps(6);
      if (window < windows - 1) steps(TrainWait);
      if (exit_seen) break;
    end
    if (!exit_seen) begin
      seq_events.flush_done = 1'b1;
      step();
      steps(4);
    end
    exit_sequence(STUCK_NONE);

    expect_true(retry_strobes == 0 && rerun_strobes == 0 && no_table_seen == '0 && !stop_seen,
                $sformatf("%s: no retry, re-run or stop ordered", name));
    expect_true(
        guard_log.signature == '0 && guard_log.interval_class == '0
                && guard_log.interval_retries == '0,
        $sformatf("%s: SIG, CLASS and RETRIES stay 0", name));
    if (fault_expected) begin
      expect_true(guard_log.result == RESULT_BIST_FAULT && guard_log.cause == fault_cause,
                  $sformatf(
                  "%s: result %0d cause 0x%08h, expected a count or test-point fault",
                  name,
                  guard_log.result,
                  guard_log.cause
                  ));
      expect_true(safe_err_p && !safe_err_n && guard_log.error, $sformatf("%s: error pair set", name
                  ));
      expect_true(exit_seen, $sformatf("%s: exit_run raised", name));
    end else begin
      expect_true(guard_log.result == RESULT_COMPLETE && guard_log.cause == '0, $sformatf(
                  "%s: result %0d cause 0x%08h", name, guard_log.result, guard_log.cause));
      expect_true(!safe_err_p && safe_err_n && !guard_log.error, $sformatf(
                  "%s: complete sets no error", name));
      expect_true(!exit_seen, $sformatf("%s: no exit_run", name));
    end
    expect_true(!pair_bad_seen, $sformatf("%s: error pair stayed complementary", name));
    if (fault == MFG_TP_LATE) clear_held_test_point();
    else clear_log();
  endtask

  // Error rails
  // Each rail's cause flops and reduction are forced one at a time, quiet
  // (the rail loses the cause) or active (the rail invents one). The other
  // rail must still report a real cause, and the pair that stops being
  // complementary must be logged as the rails cause. Rail B holds its flops
  // complemented, so its quiet value is 1.
  typedef enum int {
    RAIL_CAUSE_BIT,
    RAIL_REDUCTION,
    RAIL_ABORT_FLOP,
    RAIL_COMPARE_FLOP
  } rail_node_e;

  // level is the value forced: a cause is 1 in rail A and 0 in rail B
  task automatic force_rail_cause_bit(input bit rail_b, input int unsigned cause_bit,
                                      input bit level);
    case ({
      rail_b, level
    })
      2'b00:
      case (cause_bit)
        CAUSE_OTP_UNCORRECTABLE: force u_guard.u_log.u_rail_a.rail_cause_q[8] = 1'b0;
        CAUSE_OTP_HEADER:        force u_guard.u_log.u_rail_a.rail_cause_q[9] = 1'b0;
        CAUSE_RECORD_INDEX:      force u_guard.u_log.u_rail_a.rail_cause_q[10] = 1'b0;
        CAUSE_ONEHOT:            force u_guard.u_log.u_rail_a.rail_cause_q[11] = 1'b0;
        CAUSE_PRPG_PARITY:       force u_guard.u_log.u_rail_a.rail_cause_q[12] = 1'b0;
        CAUSE_MISR_PARITY:       force u_guard.u_log.u_rail_a.rail_cause_q[13] = 1'b0;
        CAUSE_CONFIG_PAIR:       force u_guard.u_log.u_rail_a.rail_cause_q[15] = 1'b0;
        CAUSE_TEST_POINT:        force u_guard.u_log.u_rail_a.rail_cause_q[19] = 1'b0;
        default:                 force u_guard.u_log.u_rail_a.rail_cause_q[17] = 1'b0;
      endcase
      2'b01:
      case (cause_bit)
        CAUSE_OTP_UNCORRECTABLE: force u_guard.u_log.u_rail_a.rail_cause_q[8] = 1'b1;
        CAUSE_OTP_HEADER:        force u_guard.u_log.u_rail_a.rail_cause_q[9] = 1'b1;
        CAUSE_RECORD_INDEX:      force u_guard.u_log.u_rail_a.rail_cause_q[10] = 1'b1;
        CAUSE_ONEHOT:            force u_guard.u_log.u_rail_a.rail_cause_q[11] = 1'b1;
        CAUSE_PRPG_PARITY:       force u_guard.u_log.u_rail_a.rail_cause_q[12] = 1'b1;
        CAUSE_MISR_PARITY:       force u_guard.u_log.u_rail_a.rail_cause_q[13] = 1'b1;
        CAUSE_CONFIG_PAIR:       force u_guard.u_log.u_rail_a.rail_cause_q[15] = 1'b1;
        CAUSE_TEST_POINT:        force u_guard.u_log.u_rail_a.rail_cause_q[19] = 1'b1;
        default:                 force u_guard.u_log.u_rail_a.rail_cause_q[17] = 1'b1;
      endcase
      2'b10:
      case (cause_bit)
        CAUSE_OTP_UNCORRECTABLE: force u_guard.u_log.u_rail_b.rail_cause_q[8] = 1'b0;
        CAUSE_OTP_HEADER:        force u_guard.u_log.u_rail_b.rail_cause_q[9] = 1'b0;
        CAUSE_RECORD_INDEX:      force u_guard.u_log.u_rail_b.rail_cause_q[10] = 1'b0;
        CAUSE_ONEHOT:            force u_guard.u_log.u_rail_b.rail_cause_q[11] = 1'b0;
        CAUSE_PRPG_PARITY:       force u_guard.u_log.u_rail_b.rail_cause_q[12] = 1'b0;
        CAUSE_MISR_PARITY:       force u_guard.u_log.u_rail_b.rail_cause_q[13] = 1'b0;
        CAUSE_CONFIG_PAIR:       force u_guard.u_log.u_rail_b.rail_cause_q[15] = 1'b0;
        CAUSE_TEST_POINT:        force u_guard.u_log.u_rail_b.rail_cause_q[19] = 1'b0;
        default:                 force u_guard.u_log.u_rail_b.rail_cause_q[17] = 1'b0;
      endcase
      default:
      case (cause_bit)
        CAUSE_OTP_UNCORRECTABLE: force u_guard.u_log.u_rail_b.rail_cause_q[8] = 1'b1;
        CAUSE_OTP_HEADER:        force u_guard.u_log.u_rail_b.rail_cause_q[9] = 1'b1;
        CAUSE_RECORD_INDEX:      force u_guard.u_log.u_rail_b.rail_cause_q[10] = 1'b1;
        CAUSE_ONEHOT:            force u_guard.u_log.u_rail_b.rail_cause_q[11] = 1'b1;
        CAUSE_PRPG_PARITY:       force u_guard.u_log.u_rail_b.rail_cause_q[12] = 1'b1;
        CAUSE_MISR_PARITY:       force u_guard.u_log.u_rail_b.rail_cause_q[13] = 1'b1;
        CAUSE_CONFIG_PAIR:       force u_guard.u_log.u_rail_b.rail_cause_q[15] = 1'b1;
        CAUSE_TEST_POINT:        force u_guard.u_log.u_rail_b.rail_cause_q[19] = 1'b1;
        default:                 force u_guard.u_log.u_rail_b.rail_cause_q[17] = 1'b1;
      endcase
    endcase
  endtask

  // level is the value forced onto the reduction
  task automatic force_rail_node(input bit rail_b, input rail_node_e node, input bit level);
    case ({
      rail_b, node
    })
      {
        1'b0, RAIL_REDUCTION
      } : begin
        if (level) force u_guard.u_log.u_rail_a.rail_reduced = 1'b1;
        else force u_guard.u_log.u_rail_a.rail_reduced = 1'b0;
      end
      {
        1'b1, RAIL_REDUCTION
      } : begin
        if (level) force u_guard.u_log.u_rail_b.rail_reduced = 1'b1;
        else force u_guard.u_log.u_rail_b.rail_reduced = 1'b0;
      end
      {1'b0, RAIL_ABORT_FLOP} :   force u_guard.u_log.u_rail_a.rail_abort_q = 1'b0;
      {1'b1, RAIL_ABORT_FLOP} :   force u_guard.u_log.u_rail_b.rail_abort_q = 1'b1;
      {1'b0, RAIL_COMPARE_FLOP} : force u_guard.u_log.u_rail_a.rail_compare_fail_q = 1'b0;
      default:                    force u_guard.u_log.u_rail_b.rail_compare_fail_q = 1'b1;
    endcase
  endtask

  task automatic release_rails();
    release u_guard.u_log.u_rail_a.rail_cause_q;
    release u_guard.u_log.u_rail_b.rail_cause_q;
    release u_guard.u_log.u_rail_a.rail_reduced;
    release u_guard.u_log.u_rail_b.rail_reduced;
    release u_guard.u_log.u_rail_a.rail_abort_q;
    release u_guard.u_log.u_rail_b.rail_abort_q;
    release u_guard.u_log.u_rail_a.rail_compare_fail_q;
    release u_guard.u_log.u_rail_b.rail_compare_fail_q;
  endtask

  // Inject one fault outside a run, as idle_fault_case does
  task automatic inject_idle_cause(input int unsigned cause_bit);
    step();
    case (cause_bit)
      CAUSE_ONEHOT:            seq_state = seq_state_e'(10'b00_0000_0011);
      CAUSE_PRPG_PARITY:       prpg_parity.parity_actual = 1'b1;
      CAUSE_MISR_PARITY:       misr_sig.parity_error = 1'b1;
      CAUSE_CLKB_PHASE:        occ_events.phase_error = 1'b1;
      CAUSE_OTP_UNCORRECTABLE: store_status.uncorrectable = 1'b1;
      CAUSE_OTP_HEADER:        store_status.bad_header = 1'b1;
      CAUSE_RECORD_INDEX:      store_status.index_error = 1'b1;
      CAUSE_CONFIG_PAIR:       cfg_inv.shift_len[3] = ~cfg_inv.shift_len[3];
      // tp_mode high for one cycle, because a change of tp_en would hold
      // cause 19 until rst_n
      CAUSE_TEST_POINT: begin
        tp_mode_forced = 1'b1;
        tp_mode_level  = 1'b1;
      end
      default:                 ;
    endcase
    step();
    tp_mode_forced             = 1'b0;
    prpg_parity.parity_actual  = 1'b0;
    misr_sig.parity_error      = 1'b0;
    occ_events.phase_error     = 1'b0;
    store_status.uncorrectable = 1'b0;
    store_status.bad_header    = 1'b0;
    store_status.index_error   = 1'b0;
    cfg_inv                    = ~cfg.len;
    seq_state                  = SEQ_IDLE;
    steps(8);
  endtask

  // One rail lost a cause. The other rail reports it, the pair stops being
  // complementary, and the rails cause is logged. A rail that lost one cause
  // flop still takes the rails cause and ends with the error, while a rail
  // whose reduction is stuck cannot report anything.
  task automatic expect_rail_lost(input string name, input bit rail_b,
                                  input bit [CAUSE_W-1:0] causes, input bit rail_dead);
    expect_true(
        (guard_log.cause & causes) == causes && guard_log.cause[CAUSE_RAILS], $sformatf(
        "%s: cause 0x%08h, expected 0x%08h and the rails cause", name, guard_log.cause, causes));
    expect_true(guard_log.result == RESULT_BIST_FAULT || guard_log.result == RESULT_ABORTED,
                $sformatf("%s: result %0d", name, guard_log.result));
    expect_true(guard_log.error && pair_bad_seen, $sformatf(
                "%s: the other rail reported first", name));
    if (!rail_dead) begin
      expect_true(safe_err_p && !safe_err_n, $sformatf(
                  "%s: pair (%0b, %0b) after the rails cause", name, safe_err_p, safe_err_n));
    end else if (rail_b) begin
      expect_true(safe_err_p && safe_err_n, $sformatf(
                  "%s: rail A reports, rail B stuck: pair (%0b, %0b)", name, safe_err_p, safe_err_n
                  ));
    end else begin
      expect_true(!safe_err_p && !safe_err_n, $sformatf(
                  "%s: rail B reports, rail A stuck: pair (%0b, %0b)", name, safe_err_p, safe_err_n
                  ));
    end
  endtask

  task automatic rail_case_idle(input bit rail_b, input rail_node_e node, input bit active,
                                input int unsigned cause_bit);
    string name;
    name = $sformatf(
        "rail %s %s %s, cause %0d",
        rail_b ? "B" : "A",
        node.name(),
        active ? "active" : "quiet",
        cause_bit
    );
    clear_monitor();
    $assertoff;
    if (node == RAIL_CAUSE_BIT) force_rail_cause_bit(rail_b, cause_bit, active ^ rail_b);
    else force_rail_node(rail_b, node, active ^ rail_b);
    if (active) begin
      // Nothing is wrong, yet one rail sets its error
      steps(8);
      expect_true(guard_log.cause == (CAUSE_W'(1) << CAUSE_RAILS), $sformatf(
                  "%s: cause 0x%08h, expected only the rails cause", name, guard_log.cause));
      expect_true(safe_err_p && !safe_err_n && guard_log.result == RESULT_BIST_FAULT, $sformatf(
                  "%s: pair (%0b, %0b), result %0d", name, safe_err_p, safe_err_n, guard_log.result
                  ));
    end else begin
      inject_idle_cause(cause_bit);
      expect_rail_lost(name, rail_b, CAUSE_W'(1) << cause_bit, node == RAIL_REDUCTION);
    end
    release_rails();
    steps(4);
    $asserton;
    expect_true(safe_err_p && !safe_err_n, $sformatf("%s: pair agrees once released", name));
    clear_log();
  endtask

  // Compare and abort flops of a rail lose a mismatch or an abort in a run
  task automatic rail_case_run(input bit rail_b, input rail_node_e node);
    plan_t plan;
    string name;
    name = $sformatf("rail %s %s quiet in a run", rail_b ? "B" : "A", node.name());
    plan = clean_plan(3, 2, 3);
    $assertoff;
    force_rail_node(rail_b, node, rail_b);
    if (node == RAIL_COMPARE_FLOP) begin
      plan.mismatch[1] = 4'b0001;
      run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
      expect_true(
          guard_log.cause[CAUSE_MISMATCH] && guard_log.cause[CAUSE_RAILS]
                  && guard_log.result == RESULT_BIST_FAULT && guard_log.error,
          $sformatf("%s: cause 0x%08h result %0d", name, guard_log.cause, guard_log.result));
    end else begin
      // In the windows the abort cause reaches both rails' cause flops in the
      // same cycle, so the abort flop alone carries the error only while an
      // abort in the quiesce waits for the way the run ends
      run_plan(plan, FAULT_ABORT_QUIESCE, STUCK_NONE, 0);
      expect_true(
          guard_log.cause[CAUSE_ABORT_EARLY] && guard_log.cause[CAUSE_RAILS]
                  && guard_log.result == RESULT_ABORTED && guard_log.error && pair_bad_seen,
          $sformatf("%s: cause 0x%08h result %0d", name, guard_log.cause, guard_log.result));
    end
    // The rails cause reaches the stuck rail through its cause flops
    expect_true(safe_err_p && !safe_err_n, $sformatf(
                "%s: pair (%0b, %0b)", name, safe_err_p, safe_err_n));
    release_rails();
    steps(4);
    $asserton;
    clear_log();
  endtask

  // Diagnostic re-run with the order checked against the reference
  task automatic rerun_case(input string name, input plan_t plan);
    expect_t expected;
    expected = classify(plan);
    run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
    check_log(name, expected, '1);
    check_classes(name, expected);
    expect_true(!exit_seen, $sformatf("%s: no exit_run", name));
    if (expected.reruns_total != 0 && plan.stop_on_fail) begin
      expect_true(stop_seen && stop_cycle > rerun_compare_cycle, $sformatf(
                  "%s: stop only after the re-run's last unload", name));
    end
    clear_log();
  endtask

  // Stuck nodes of the log's copy of the cause path
  // Each case runs with one node of the log's own copy forced, which the
  // second copy has to catch. None may end as a pass, as complete, or with
  // the error pair clear.
  typedef enum int {
    STUCK_CHECK_FLOP,
    STUCK_CHECK_COPY,
    STUCK_CAUSE_BIT,
    STUCK_CAUSE_COPY
  } stuck_copy_e;

  task automatic force_copy_node(input stuck_copy_e node, input int unsigned cause_bit);
    case ({
      node, cause_bit
    })
      {
        STUCK_CHECK_FLOP, CAUSE_PRPG_PARITY
      } :
      force u_guard.u_health.health_prpg_parity_error_q = 1'b0;
      {STUCK_CHECK_FLOP, CAUSE_ONEHOT} : force u_guard.u_health.health_onehot_error_q = 1'b0;
      {
        STUCK_CHECK_FLOP, CAUSE_OTP_UNCORRECTABLE
      } :
      force u_guard.u_health.health_otp_uncorrectable_q = 1'b0;
      {STUCK_CHECK_FLOP, CAUSE_CONFIG_PAIR} : force u_guard.u_count.count_config_error_q = 1'b0;
      {
        STUCK_CHECK_COPY, CAUSE_PRPG_PARITY
      } :
      force u_guard.u_health.health_prpg_parity_error_inv_q = 1'b1;
      {STUCK_CHECK_COPY, CAUSE_ONEHOT} : force u_guard.u_health.health_onehot_error_inv_q = 1'b1;
      {
        STUCK_CHECK_COPY, CAUSE_OTP_UNCORRECTABLE
      } :
      force u_guard.u_health.health_otp_uncorrectable_inv_q = 1'b1;
      {STUCK_CHECK_COPY, CAUSE_CONFIG_PAIR} : force u_guard.u_count.count_config_error_inv_q = 1'b1;
      {STUCK_CAUSE_BIT, CAUSE_PRPG_PARITY} : force u_guard.u_log.log_cause_q[12] = 1'b0;
      {STUCK_CAUSE_BIT, CAUSE_ONEHOT} : force u_guard.u_log.log_cause_q[11] = 1'b0;
      {STUCK_CAUSE_BIT, CAUSE_OTP_UNCORRECTABLE} : force u_guard.u_log.log_cause_q[8] = 1'b0;
      {STUCK_CAUSE_BIT, CAUSE_CONFIG_PAIR} : force u_guard.u_log.log_cause_q[15] = 1'b0;
      {STUCK_CAUSE_COPY, CAUSE_PRPG_PARITY} : force u_guard.u_shadow.shadow_cause_inv_q[12] = 1'b1;
      {STUCK_CAUSE_COPY, CAUSE_ONEHOT} : force u_guard.u_shadow.shadow_cause_inv_q[11] = 1'b1;
      {
        STUCK_CAUSE_COPY, CAUSE_OTP_UNCORRECTABLE
      } :
      force u_guard.u_shadow.shadow_cause_inv_q[8] = 1'b1;
      default: force u_guard.u_shadow.shadow_cause_inv_q[15] = 1'b1;
    endcase
  endtask

  task automatic release_copy_nodes();
    release u_guard.u_health.health_prpg_parity_error_q;
    release u_guard.u_health.health_onehot_error_q;
    release u_guard.u_health.health_otp_uncorrectable_q;
    release u_guard.u_count.count_config_error_q;
    release u_guard.u_health.health_prpg_parity_error_inv_q;
    release u_guard.u_health.health_onehot_error_inv_q;
    release u_guard.u_health.health_otp_uncorrectable_inv_q;
    release u_guard.u_count.count_config_error_inv_q;
    release u_guard.u_log.log_cause_q;
    release u_guard.u_shadow.shadow_cause_inv_q;
  endtask

  task automatic copy_node_case(input stuck_copy_e node, input int unsigned cause_bit);
    string name;
    name = $sformatf("%s quiet, cause %0d", node.name(), cause_bit);
    clear_monitor();
    $assertoff;
    force_copy_node(node, cause_bit);
    if (cause_bit == CAUSE_ONEHOT) seq_state = SEQ_IDLE;
    inject_idle_cause(cause_bit);
    expect_true(
        guard_log.cause[cause_bit] && guard_log.cause[CAUSE_RAILS], $sformatf(
        "%s: cause 0x%08h, expected bit %0d and the rails cause", name, guard_log.cause, cause_bit
        ));
    expect_true(guard_log.result == RESULT_BIST_FAULT, $sformatf(
                "%s: result %0d", name, guard_log.result));
    expect_true(guard_log.error && (safe_err_p || !safe_err_n), $sformatf(
                "%s: pair (%0b, %0b)", name, safe_err_p, safe_err_n));
    // The copies stay split until the log is rebuilt, so reset instead of a clear
    release_copy_nodes();
    apply_reset(3);
    $asserton;
  endtask

  // Latent stuck nodes of the second copy alone
  // Outside a run and with no fault, one copy of the sticky causes or of the
  // compare valid is forced. The rails see nothing, so only the cross-check
  // of the two copies can report it, as cause 16. The CAUSE register reads
  // the OR of both cause vectors, so an invented cause reads as well.
  typedef enum int {
    SPLIT_CAUSE_COPY,
    SPLIT_VALID_COPY
  } split_copy_e;

  task automatic split_copy_case(input split_copy_e node);
    string               name;
    bit    [CAUSE_W-1:0] expected;
    name = $sformatf("%s active, no fault", node.name());
    clear_monitor();
    $assertoff;
    steps(2);
    if (node == SPLIT_CAUSE_COPY) begin
      force u_guard.u_shadow.shadow_cause_inv_q[CAUSE_PRPG_PARITY] = 1'b0;
      expected = (CAUSE_W'(1) << CAUSE_RAILS) | (CAUSE_W'(1) << CAUSE_PRPG_PARITY);
    end else begin
      force u_guard.u_shadow.shadow_valid_n_q1 = 1'b0;
      expected = CAUSE_W'(1) << CAUSE_RAILS;
    end
    steps(8);
    expect_true(guard_log.cause == expected, $sformatf(
                "%s: cause 0x%08h, expected 0x%08h", name, guard_log.cause, expected));
    expect_true(guard_log.result == RESULT_BIST_FAULT, $sformatf(
                "%s: result %0d", name, guard_log.result));
    expect_true(safe_err_p && !safe_err_n && guard_log.error, $sformatf(
                "%s: pair (%0b, %0b)", name, safe_err_p, safe_err_n));
    expect_true(!exit_seen && !force_seen, $sformatf("%s: no exit and no forced state", name));
    // The copies stay split until the log is rebuilt, so reset instead of a clear
    release u_guard.u_shadow.shadow_cause_inv_q;
    release u_guard.u_shadow.shadow_valid_n_q1;
    apply_reset(3);
    $asserton;
  endtask

  task automatic expect_not_pass(input string name, input bit pair_set);
    expect_true(
        guard_log.result != RESULT_PASS && guard_log.result != RESULT_COMPLETE
                && guard_log.result != RESULT_NONE && guard_log.result != RESULT_RUNNING,
        $sformatf("%s: result %0d", name, guard_log.result));
    if (pair_set) begin
      expect_true(safe_err_p && !safe_err_n && guard_log.error, $sformatf(
                  "%s: pair (%0b, %0b)", name, safe_err_p, safe_err_n));
    end else begin
      expect_true(safe_err_p || !safe_err_n, $sformatf(
                  "%s: pair (%0b, %0b) is clear", name, safe_err_p, safe_err_n));
    end
  endtask

  // Retry counts of the log lost in a run whose interval never matches
  // The retry policy then keeps allowing another attempt. The guard must end
  // the run with a count fault at the first order past RETRY_LIMIT plus the
  // re-run, and take the exit within the usual latency.
  typedef enum int {
    RETRIES_ALL_ZERO,
    RETRIES_FLOP_BIT,
    RETRIES_FLOP_HIGH,
    RETRIES_READ_BIT,
    RETRIES_AND_ORDERS
  } retries_stuck_e;

  task automatic retry_loop_case(input string name, input plan_t plan, input retries_stuck_e node,
                                 input int unsigned orders_expected);
    int unsigned orders;
    $assertoff;
    case (node)
      RETRIES_ALL_ZERO:  force u_guard.u_log.log_retries_q = '0;
      RETRIES_FLOP_BIT:  force u_guard.u_log.log_retries_q[0][0] = 1'b0;
      RETRIES_FLOP_HIGH: force u_guard.u_log.log_retries_q[0][1] = 1'b0;
      RETRIES_READ_BIT:  force u_guard.u_log.log_retries_used[0] = 1'b0;
      default: begin
        force u_guard.u_log.log_retries_q = '0;
        force u_guard.u_count.count_interval_orders_q = '0;
      end
    endcase
    run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
    release u_guard.u_log.log_retries_q;
    release u_guard.u_log.log_retries_q[0][0];
    release u_guard.u_log.log_retries_q[0][1];
    release u_guard.u_log.log_retries_used[0];
    release u_guard.u_count.count_interval_orders_q;
    orders = retry_strobes + rerun_strobes;
    expect_true(
        guard_log.result == RESULT_BIST_FAULT && guard_log.cause[CAUSE_COUNT]
                && guard_log.cause[CAUSE_MISMATCH],
        $sformatf("%s: result %0d cause 0x%08h", name, guard_log.result, guard_log.cause));
    expect_true(safe_err_p && !safe_err_n, $sformatf("%s: error pair set", name));
    expect_true(orders == orders_expected, $sformatf(
                "%s: %0d retry and re-run orders, expected %0d", name, orders, orders_expected));
    expect_true(exit_seen && exit_cycle - last_order_cycle <= ExitLatencyMax, $sformatf(
                "%s: exit_run %0d cycles after the last order", name, exit_cycle - last_order_cycle
                ));
    expect_true(!force_seen, $sformatf("%s: normal exit, no forced safe state", name));
    apply_reset(3);
    $asserton;
  endtask

  task automatic stuck_node_cases();
    plan_t plan;
    stuck_copy_e nodes[4] = '{
        STUCK_CHECK_FLOP,
        STUCK_CHECK_COPY,
        STUCK_CAUSE_BIT,
        STUCK_CAUSE_COPY
    };
    int unsigned causes[4] = '{
        CAUSE_PRPG_PARITY,
        CAUSE_ONEHOT,
        CAUSE_OTP_UNCORRECTABLE,
        CAUSE_CONFIG_PAIR
    };
    foreach (nodes[node]) begin
      foreach (causes[index]) copy_node_case(nodes[node], causes[index]);
    end
    split_copy_case(SPLIT_CAUSE_COPY);
    split_copy_case(SPLIT_VALID_COPY);

    // Run mode flop of the log stuck at manufacturing in a failing BIST run
    plan             = clean_plan(3, 2, 3);
    plan.mismatch[1] = 4'b0001;
    $assertoff;
    force u_guard.u_log.log_mode_q = MODE_MFG;
    run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
    release u_guard.u_log.log_mode_q;
    expect_not_pass("log mode stuck at manufacturing", 1'b1);
    expect_true(guard_log.cause[CAUSE_RAILS], "log mode stuck: rails cause");
    apply_reset(3);
    $asserton;

    // Fail flag of the log stuck at 0
    $assertoff;
    force u_guard.u_log.log_any_fail_q = 1'b0;
    run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
    release u_guard.u_log.log_any_fail_q;
    expect_not_pass("fail flag stuck at 0", 1'b1);
    apply_reset(3);
    $asserton;

    // Mismatch node of the log stuck at 0, the interval reads pass
    $assertoff;
    force u_guard.u_log.log_mismatch = 1'b0;
    run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
    release u_guard.u_log.log_mismatch;
    expect_not_pass("mismatch node stuck at 0", 1'b1);
    apply_reset(3);
    $asserton;

    // Retry counts of the log lost with a permanent mismatch: the orders of
    // the interval are bounded by the guard's own count of them
    plan             = clean_plan(2, 2, 3);
    plan.retry_limit = 2;
    plan.mismatch[0] = 4'b1111;
    retry_loop_case("retry counts stuck at 0", plan, RETRIES_ALL_ZERO, 3);
    plan.diag_enable = 1'b1;
    retry_loop_case("retry counts stuck at 0 with DIAG_EN", plan, RETRIES_ALL_ZERO, 4);

    // Bit 0 of interval 0's count stuck at 0 in the flop or in the read of
    // the retry policy, with the self-fault campaign's limit and stop
    plan              = clean_plan(4, 2, 3);
    plan.retry_limit  = 1;
    plan.stop_on_fail = 1'b1;
    plan.mismatch[0]  = 4'b1111;
    retry_loop_case("interval 0 retry count bit 0 stuck at 0", plan, RETRIES_FLOP_BIT, 2);
    retry_loop_case("interval 0 retry count read bit 0 stuck at 0", plan, RETRIES_READ_BIT, 2);
    plan.retry_limit = 3;
    retry_loop_case("interval 0 retry count bit 1 stuck at 0, limit 3", plan, RETRIES_FLOP_HIGH, 4);
    plan.retry_limit = 2;
    plan.mismatch[0] = 4'b0000;
    plan.mismatch[2] = 4'b1111;
    retry_loop_case("interval 2 retry count read bit 0 stuck at 0", plan, RETRIES_READ_BIT, 3);

    // With the interval count lost as well, the run's own bound still ends
    // the loop
    plan             = clean_plan(2, 2, 3);
    plan.retry_limit = 2;
    plan.mismatch[0] = 4'b1111;
    retry_loop_case("retry counts and interval order count stuck at 0", plan, RETRIES_AND_ORDERS,
                    (2 << RETRY_W) + 1);

    // LOG_CLEAR stuck at 1 from reset, then a failing run
    $assertoff;
    apply_reset(3);
    clear_stuck = 1'b1;
    steps(8);
    expect_true(
        guard_log.cause == (CAUSE_W'(1) << CAUSE_RAILS) && safe_err_p && !safe_err_n, $sformatf(
        "stuck LOG_CLEAR: cause 0x%08h pair (%0b, %0b)", guard_log.cause, safe_err_p, safe_err_n));
    plan             = clean_plan(3, 2, 3);
    plan.mismatch[2] = 4'b0001;
    run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
    steps(20);
    expect_not_pass("stuck LOG_CLEAR, failing run", 1'b1);
    clear_stuck = 1'b0;
    apply_reset(3);
    $asserton;
    steps(2);
  endtask

  // Random plans against the reference classification
  // Low-toggle and capture-train checks
  // Settings of sweep run r, interval i: every capture setting once over 14
  // runs of 16 intervals, and the shares 0 to 7 twice per run
  function automatic cap_cfg_t sweep_capture(input int unsigned index);
    cap_cfg_t setting;
    setting.pulses_a_m1 = 2'(index % 4);
    setting.pulses_b_m1 = 2'((index / 4) % 4);
    setting.b_first     = 1'((index / 16) % 2);
    setting.stagger     = 3'(index / 32);
    return setting;
  endfunction

  task automatic stimulus_sweep_case();
    plan_t plan;
    stimulus_given = 1'b1;
    toggle_model   = 1'b1;
    for (int unsigned run = 0; run < 14; run++) begin
      for (int unsigned i = 0; i < NUM_INTERVALS_MAX; i++) begin
        capture_settings[i] = sweep_capture(run * NUM_INTERVALS_MAX + i);
        shares[i]           = 3'(i % 8);
      end
      plan = clean_plan(NUM_INTERVALS_MAX, 1 + run % 3, 2 + run % 4);
      run_and_check($sformatf("capture and share sweep %0d", run), plan);
    end
    stimulus_given = 1'b0;
    toggle_model   = 1'b0;
  endtask

  // One run with a fault in the hold groups or a train: a BIST fault with
  // exactly the check's cause, then a reset because both errors hold
  task automatic stimulus_fault_case(input string name, input plan_t plan,
                                     input int unsigned cause_bit, input bit latency_known);
    bit [CAUSE_W-1:0] causes;
    causes = CAUSE_W'(1) << cause_bit;
    for (int i = 0; i < NUM_INTERVALS_MAX; i++) begin
      if (plan.mismatch[i] != '0) causes[CAUSE_MISMATCH] = 1'b1;
    end
    toggle_model = 1'b1;
    run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
    expect_true(guard_log.result == RESULT_BIST_FAULT && guard_log.cause == causes, $sformatf(
                "%s: result %0d cause 0x%08h", name, guard_log.result, guard_log.cause));
    expect_true(safe_err_p && !safe_err_n && exit_seen && !force_seen, $sformatf(
                "%s: error pair (%0b, %0b) exit %0b", name, safe_err_p, safe_err_n, exit_seen));
    if (latency_known) begin
      expect_true(exit_cycle - cause_cycle <= ExitLatencyMax, $sformatf(
                  "%s: exit_run %0d cycles after the fault", name, exit_cycle - cause_cycle));
    end
    sticky_cause = int'(cause_bit);
    clear_log();
    sticky_cause        = -1;
    toggle_model        = 1'b0;
    toggle_fault        = TOGGLE_CLEAN;
    toggle_fault_window = -1;
    train_fault_window  = -1;
    stimulus_given      = 1'b0;
    apply_reset(3);
  endtask

  task automatic stimulus_fault_cases();
    plan_t plan;
    stimulus_given = 1'b1;
    for (int unsigned i = 0; i < NUM_INTERVALS_MAX; i++) begin
      shares[i]           = 3'd3;
      capture_settings[i] = '{stagger: 3'd3, b_first: 1'b0, pulses_b_m1: 2'd1, pulses_a_m1: 2'd1};
    end
    plan                = clean_plan(3, 4, 3);

    // Interval 1 holds groups 1 to 3 in pattern 0 and 2 to 4 in pattern 1
    toggle_fault_window = 5;
    toggle_fault        = TOGGLE_FLIP_GROUP;
    stimulus_fault_case("held group flipped", plan, CAUSE_CONFIG_PAIR, 1'b1);
    stimulus_given      = 1'b1;
    toggle_fault_window = 5;
    toggle_fault        = TOGGLE_HOLD_LAST;
    stimulus_fault_case("last step held", plan, CAUSE_CONFIG_PAIR, 1'b1);
    stimulus_given      = 1'b1;
    toggle_fault_window = 4;
    toggle_fault        = TOGGLE_HOLD_RESEED;
    stimulus_fault_case("reseed step held", plan, CAUSE_CONFIG_PAIR, 1'b1);
    stimulus_given      = 1'b1;
    toggle_fault_window = 5;
    toggle_fault        = TOGGLE_SHARE_HIGH;
    stimulus_fault_case("share one too high", plan, CAUSE_CONFIG_PAIR, 1'b1);
    stimulus_given      = 1'b1;
    toggle_fault_window = 5;
    toggle_fault        = TOGGLE_NO_STEP;
    stimulus_fault_case("selector not stepped", plan, CAUSE_CONFIG_PAIR, 1'b1);

    // The retry of interval 1 must restart from 0x81, pattern 4 holds group 0
    plan.retry_limit    = 1;
    plan.mismatch[1]    = 4'b0001;
    stimulus_given      = 1'b1;
    toggle_fault_window = 4;
    toggle_fault        = TOGGLE_RETRY_RUNNING;
    stimulus_fault_case("selector running over a retry", plan, CAUSE_CONFIG_PAIR, 1'b1);
    plan = clean_plan(3, 4, 3);

    // Trains of interval 1: two A pulses, two B pulses 3 or 4 edges later
    for (int fault = TRAIN_EXTRA_A; fault <= TRAIN_WIDE_STAGGER; fault++) begin
      stimulus_given     = 1'b1;
      train_fault        = train_fault_e'(fault);
      train_fault_window = 5;
      if (fault == TRAIN_SWAPPED) capture_settings[1].b_first = 1'b1;
      stimulus_fault_case($sformatf("train fault %0d", fault), plan, CAUSE_COUNT, 1'b0);
    end

    // The loop widens a B-first stagger, so the A-first one gets its own run
    capture_settings[1].b_first = 1'b0;
    stimulus_given              = 1'b1;
    train_fault                 = TRAIN_WIDE_STAGGER;
    train_fault_window          = 5;
    stimulus_fault_case("train fault wide stagger, A first", plan, CAUSE_COUNT, 1'b0);
    train_fault  = TRAIN_CLEAN;

    // Manufacturing runs hold no group, and take CAPTURE
    toggle_model = 1'b1;
    sticky_cause = CAUSE_CONFIG_PAIR;
    manufacturing_case("manufacturing run, group held", 2, 3, 4, MFG_TOGGLE_HOLD);
    apply_reset(3);
    sticky_cause = CAUSE_COUNT;
    manufacturing_case("manufacturing run, extra A pulse", 2, 3, 4, MFG_TRAIN_EXTRA);
    apply_reset(3);
    sticky_cause = -1;
    manufacturing_case("manufacturing run with steps", 3, 2, 3, MFG_CLEAN);
    toggle_model   = 1'b0;
    stimulus_given = 1'b0;
  endtask

  // Top-up streams
  // Intervals 0 and 2 of a three-interval plan are top-up intervals, with D
  // = P and a pseudo-random tail after D = 3, and interval 1 is
  // pseudo-random. L is chosen per C so that some streams end in a partial
  // word and others in a whole one.
  function automatic int unsigned topup_shift_len(input int unsigned c);
    case (c)
      1:       return 20;
      2:       return 20;
      4:       return 16;
      default: return 10;
    endcase
  endfunction

  function automatic plan_t topup_plan(input int unsigned c);
    plan_t plan;
    plan = clean_plan(3, 4, topup_shift_len(c));
    topup_setup(0, 4, c, plan.shift_len);
    topup_setup(1, 0, c, plan.shift_len);
    topup_setup(2, 3, c, plan.shift_len);
    return plan;
  endfunction

  function automatic int unsigned topup_total_words(input plan_t plan);
    int unsigned total = 0;
    for (int unsigned i = 0; i < plan.intervals; i++) total += topup_words[i];
    return total;
  endfunction

  // Bits of one slot set to 0, so that leaving the slot out changes no fold
  function automatic void topup_zero_slot(input int unsigned interval, input int unsigned slot);
    int unsigned first_bit;
    first_bit = slot * topup_c[interval];
    for (int unsigned channel = 0; channel < topup_c[interval]; channel++) begin
      topup_stream[interval][(first_bit+channel)/64][(first_bit+channel)%64] = 1'b0;
    end
  endfunction

  task automatic topup_reset_knobs();
    topup_model          = 1'b0;
    topup_fault          = TOPUP_CLEAN;
    topup_fault_window   = -1;
    topup_fault_interval = -1;
    topup_fault_shift    = 0;
    toggle_model         = 1'b0;
    stimulus_given       = 1'b0;
  endtask

  task automatic topup_clean_case(input string name, input plan_t plan);
    bit retried;
    retried = 1'b0;
    for (int i = 0; i < NUM_INTERVALS_MAX; i++) retried |= plan.mismatch[i] != '0;
    topup_model      = 1'b1;
    topup_slices     = 0;
    topup_words_done = 0;
    run_and_check(name, plan);
    if (!retried) begin
      expect_true(topup_words_done == topup_total_words(plan), $sformatf(
                  "%s: %0d stream words left the unpacker, expected %0d",
                  name,
                  topup_words_done,
                  topup_total_words(
                      plan
                  )
                  ));
    end
    topup_reset_knobs();
  endtask

  // A fault ends the run as a BIST fault with exactly its cause, which holds
  // through LOG_CLEAR until rst_n. An injection fault reaches exit_run within
  // TopupExitLatency cycles, the two registered stages of the slot checks
  // plus the log.
  localparam longint unsigned TopupExitLatency = 6;

  task automatic topup_fault_case(input string name, input plan_t plan,
                                  input int unsigned cause_bit, input bit latency_known);
    bit [CAUSE_W-1:0] causes;
    causes = CAUSE_W'(1) << cause_bit;
    for (int i = 0; i < NUM_INTERVALS_MAX; i++) begin
      if (plan.mismatch[i] != '0) causes[CAUSE_MISMATCH] = 1'b1;
    end
    topup_model = 1'b1;
    run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
    expect_true(guard_log.result == RESULT_BIST_FAULT && guard_log.cause == causes, $sformatf(
                "%s: result %0d cause 0x%08h, expected 0x%08h",
                name,
                guard_log.result,
                guard_log.cause,
                causes
                ));
    expect_true(safe_err_p && !safe_err_n && exit_seen && !force_seen, $sformatf(
                "%s: error pair (%0b, %0b) exit %0b", name, safe_err_p, safe_err_n, exit_seen));
    if (latency_known) begin
      expect_true(exit_seen && exit_cycle - cause_cycle <= TopupExitLatency, $sformatf(
                  "%s: exit_run %0d cycles after the injection", name, exit_cycle - cause_cycle));
    end
    sticky_cause = int'(cause_bit);
    clear_log();
    sticky_cause = -1;
    topup_reset_knobs();
    apply_reset(3);
    expect_true(
        guard_log.result == RESULT_NONE && guard_log.cause == '0 && !safe_err_p && safe_err_n,
        $sformatf("%s: rst_n clears the held cause", name));
  endtask

  task automatic topup_clean_cases();
    plan_t plan;
    for (int unsigned c = 1; c <= 8; c *= 2) begin
      plan = topup_plan(c);
      topup_clean_case($sformatf("top-up run, C = %0d", c), plan);
    end
    // No group is held in a top-up interval, whatever LOW_TOGGLE says
    plan           = topup_plan(4);
    stimulus_given = 1'b1;
    toggle_model   = 1'b1;
    for (int unsigned i = 0; i < NUM_INTERVALS_MAX; i++) begin
      shares[i]           = 3'd3;
      capture_settings[i] = random_capture();
    end
    topup_clean_case("top-up run with ring steps, LOW_TOGGLE 3 in the record", plan);
  endtask

  task automatic topup_fold_cases();
    plan_t plan;
    // One bit of the highest folded channel flipped in pattern 1, shift 5
    for (int unsigned c = 1; c <= 8; c *= 2) begin
      plan               = topup_plan(c);
      topup_fault        = TOPUP_FLIP;
      topup_fault_window = 1;
      topup_fault_shift  = 5;
      topup_fault_case($sformatf("top-up fold mismatch, C = %0d", c), plan, CAUSE_STREAM_PARITY,
                       1'b0);
    end
    // C = 1, L = 20: slot 70 of interval 0 lies in its partial last word
    plan               = topup_plan(1);
    topup_fault        = TOPUP_FLIP;
    topup_fault_window = 3;
    topup_fault_shift  = 10;
    topup_fault_case("top-up fold mismatch in a partial last word", plan, CAUSE_STREAM_PARITY,
                     1'b0);
    // C = 8, L = 10: interval 2 ends in a partial word, flipped at its last slot
    plan               = topup_plan(8);
    topup_fault        = TOPUP_FLIP;
    topup_fault_window = 2 * 4 + 2;
    topup_fault_shift  = 9;
    topup_fault_case("top-up fold mismatch at the last slot of a tail interval", plan,
                     CAUSE_STREAM_PARITY, 1'b0);
  endtask

  task automatic topup_length_cases();
    plan_t plan;
    for (int unsigned interval = 0; interval <= 2; interval += 2) begin
      plan                 = topup_plan(2);
      topup_fault          = TOPUP_LEN_SHORT;
      topup_fault_interval = int'(interval);
      topup_fault_case($sformatf("top-up interval %0d: one word short of STREAM_LEN", interval),
                       plan, CAUSE_STREAM_LENGTH, 1'b0);
      plan                 = topup_plan(2);
      topup_fault          = TOPUP_LEN_LONG;
      topup_fault_interval = int'(interval);
      topup_fault_case($sformatf("top-up interval %0d: one word over STREAM_LEN", interval), plan,
                       CAUSE_STREAM_LENGTH, 1'b0);
      plan                 = topup_plan(8);
      topup_fault          = TOPUP_LAST_MISSING;
      topup_fault_interval = int'(interval);
      topup_fault_case($sformatf("top-up interval %0d: last flag missing", interval), plan,
                       CAUSE_STREAM_LENGTH, 1'b0);
    end
  endtask

  task automatic topup_slot_cases();
    plan_t plan;
    // First shift of the pseudo-random tail of interval 2 (D = 3)
    plan               = topup_plan(4);
    topup_fault        = TOPUP_OUTSIDE;
    topup_fault_window = 2 * 4 + 3;
    topup_fault_shift  = 0;
    topup_fault_case("injection into the first slot of the tail", plan, CAUSE_STREAM_LENGTH, 1'b1);
    // A shift in the middle of the pseudo-random interval 1
    plan               = topup_plan(1);
    topup_fault        = TOPUP_OUTSIDE;
    topup_fault_window = 1 * 4 + 2;
    topup_fault_shift  = 7;
    topup_fault_case("injection into a pseudo-random interval", plan, CAUSE_STREAM_LENGTH, 1'b1);
    // Slot 18 of interval 0, C = 4, inside its second word
    plan = topup_plan(4);
    topup_zero_slot(0, 18);
    topup_fault        = TOPUP_MISSING;
    topup_fault_window = 1;
    topup_fault_shift  = 2;
    topup_fault_case("deterministic slot without its injection", plan, CAUSE_STREAM_LENGTH, 1'b0);
  endtask

  // A retry of interval 0, ordered at its compare while interval 1 shifts,
  // cuts the top-up window of interval 1 and the unpacker drops its word.
  // The flush drops the partial fold, so every attempt passes its checks.
  task automatic topup_flush_cases();
    plan_t plan;
    for (int unsigned run = 0; run < 8; run++) begin
      plan = clean_plan(3, 3, 20);
      topup_setup(0, 2, 2, plan.shift_len);
      topup_setup(1, 3, 1 << (run % 4), plan.shift_len);
      topup_setup(2, 1, 4, plan.shift_len);
      plan.retry_limit = 1;
      plan.mismatch[0] = 4'b0001;
      plan.mismatch[1] = run % 2 == 0 ? 4'b0001 : 4'b0000;
      topup_clean_case($sformatf("top-up retry over a cut window %0d", run), plan);
    end
  endtask

  task automatic topup_toggle_case();
    plan_t plan;
    plan           = topup_plan(2);
    stimulus_given = 1'b1;
    toggle_model   = 1'b1;
    for (int unsigned i = 0; i < NUM_INTERVALS_MAX; i++) begin
      shares[i]           = 3'd2;
      capture_settings[i] = random_capture();
    end
    topup_fault          = TOPUP_HOLD;
    topup_fault_interval = 2;
    topup_fault_case("groups held in a top-up interval", plan, CAUSE_CONFIG_PAIR, 1'b0);
  endtask

  // Stream waits: with no read outstanding they count towards the progress
  // limit and the pulse limit, with a read outstanding WDOG_OTP bounds them,
  // and they are never a droop pause
  task automatic stream_wait_case(input string name, input bit read_outstanding,
                                  input bit pulse_limit);
    int unsigned limit;
    int unsigned cause_bit;
    set_config(2, 2, 4, 0, 1'b0);
    cfg.wdog_progress = pulse_limit ? 16'd4000 : 16'd200;
    cfg.wdog_otp      = 16'd300;
    limit             = pulse_limit ? GUARD_PULSE_CYCLES : (read_outstanding ? 300 : 200);
    cause_bit         = read_outstanding ? CAUSE_TIMEOUT_OTP : CAUSE_TIMEOUT_PROGRESS;
    clear_monitor();
    start_run();
    quiesce(4);
    occ_events.shift_pulse = 1'b1;
    seq_events.progress    = 1'b1;
    step();
    seq_events.stream_wait = 1'b1;
    if (read_outstanding) begin
      store_status.otp_issue = 1'b1;
      store_status.otp_wait  = 1'b1;
      step();
      store_status.otp_issue = 1'b0;
    end
    // The sequencer's own progress strobes do not restart the pulse limit
    for (int unsigned n = 0; n < limit + 8; n++) begin
      if (pulse_limit && n % 100 == 99) seq_events.progress = 1'b1;
      step();
      if (n == limit - 8) begin
        expect_true(!exit_seen && guard_log.cause == '0, $sformatf(
                    "%s: no timeout %0d cycles into the wait", name, n));
      end
    end
    steps(int'(ExitLatencyMax));
    expect_true(exit_seen && guard_log.cause == CAUSE_W'(1) << cause_bit, $sformatf(
                "%s: timeout with cause 0x%08h", name, guard_log.cause));
    seq_events.stream_wait = 1'b0;
    store_status.otp_wait  = 1'b0;
    exit_sequence(STUCK_NONE);
    expect_true(guard_log.result == RESULT_BIST_FAULT, $sformatf("%s: result", name));
    clear_log();
  endtask

  // A cause two edges into a train: the exit cuts the train, which is never
  // checked, so the run keeps only its own cause
  task automatic train_cut_case(input string name, input fault_e cut, input result_e result,
                                input int unsigned cause_bit);
    plan_t   plan;
    expect_t expected;
    plan             = clean_plan(3, 2, 4);
    expected         = classify(plan);
    expected.result  = result;
    expected.cause   = CAUSE_W'(1) << cause_bit;
    expected.error   = 1'b1;
    toggle_model     = 1'b1;
    train_cut        = cut;
    train_cut_window = 3;
    run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
    check_log(name, expected, '1);
    expect_true(exit_seen && !force_seen, $sformatf("%s: exit %0b", name, exit_seen));
    train_cut_window = -1;
    toggle_model     = 1'b0;
    clear_log();
    apply_reset(3);
  endtask

  // Test-point change time (cause 19) and run status (cause 20)
  // Each fault case checks the cause in both copies of the cause path (the
  // log's and the complemented second copy) and prints the cycles from the
  // faulty cycle to the cause in the log and to exit_run.
  longint unsigned cause_logged_cycle;
  int              cause_watch = -1;

  always @(posedge clk) begin
    if (rst_n && cause_watch >= 0 && guard_log.cause[cause_watch] && cause_logged_cycle == 0) begin
      cause_logged_cycle <= cycle + 1;
    end
  end

  task automatic expect_cause_copies(input string name, input int unsigned cause_bit);
    expect_true(
        u_guard.u_log.log_cause_q[cause_bit] && !u_guard.u_shadow.shadow_cause_inv_q[cause_bit],
        $sformatf(
        "%s: cause %0d in the log 0x%08h and the second copy 0x%08h",
        name,
        cause_bit,
        u_guard.u_log.log_cause_q,
        ~u_guard.u_shadow.shadow_cause_inv_q
        ));
  endtask

  task automatic watch_cause(input int unsigned cause_bit);
    cause_watch        = int'(cause_bit);
    cause_logged_cycle = 0;
  endtask

  // A run with a test-point change at the wrong edge: cause 19 alone, the exit
  // within ExitLatencyMax cycles
  task automatic tp_time_case(input string name, input plan_t plan, input tp_time_e fault,
                              input int window);
    bit mismatched;
    mismatched = 1'b0;
    for (int i = 0; i < NUM_INTERVALS_MAX; i++) if (plan.mismatch[i] != '0) mismatched = 1'b1;
    tp_time_fault  = fault;
    tp_time_window = window;
    clear_monitor();
    watch_cause(CAUSE_TEST_POINT);
    run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
    tp_time_fault  = TP_TIME_NONE;
    tp_time_window = -1;
    expect_true(
        guard_log.result == RESULT_BIST_FAULT
                && (guard_log.cause & ~CAUSE_W'(1)) == (CAUSE_W'(1) << CAUSE_TEST_POINT)
 && guard_log.cause[CAUSE_MISMATCH] == mismatched && safe_err_p
                && !safe_err_n && guard_log.error,
        $sformatf(
        "%s: result %0d cause 0x%08h pair (%0b, %0b)",
        name,
        guard_log.result,
        guard_log.cause,
        safe_err_p,
        safe_err_n
        ));
    expect_cause_copies(name, CAUSE_TEST_POINT);
    expect_true(
        exit_seen && exit_cycle - cause_cycle <= ExitLatencyMax, $sformatf(
        "%s: exit_run %0b, %0d cycles after the change", name, exit_seen, exit_cycle - cause_cycle
        ));
    expect_true(
        cause_logged_cycle != 0 && cause_logged_cycle - cause_cycle <= 3, $sformatf(
        "%s: cause logged %0d cycles after the change", name, cause_logged_cycle - cause_cycle));
    $display("%s: cause 19 logged %0d cycles and exit_run %0d cycles after the change", name,
             cause_logged_cycle - cause_cycle, exit_cycle - cause_cycle);
    expect_true(!force_seen, $sformatf("%s: no forced safe state", name));
    cause_watch = -1;
    // A lost commit changes nothing at a wrong edge, every other fault does
    if (fault == TP_TIME_LOST) clear_log();
    else clear_held_test_point();
  endtask

  // Run status held at 1 with no run (the self-fault campaign's entry_q into
  // seq_access_status stuck at 1) or a glitch of one cycle. Logged with no exit
  // and no forced state, held through LOG_CLEAR until rst_n.
  task automatic run_status_idle_case(input string name, input bit busy, input bit held);
    clear_monitor();
    step();
    watch_cause(CAUSE_RUN_STATUS);
    cause_cycle        = cycle + 1;
    status_stuck_level = 1'b1;
    status_stuck_run   = !busy;
    status_stuck_busy  = busy;
    step();
    if (!held) begin
      status_stuck_run  = 1'b0;
      status_stuck_busy = 1'b0;
    end
    steps(8);
    expect_true(
        guard_log.result == RESULT_BIST_FAULT
                && guard_log.cause == (CAUSE_W'(1) << CAUSE_RUN_STATUS) && safe_err_p
                && !safe_err_n && guard_log.error,
        $sformatf(
        "%s: result %0d cause 0x%08h pair (%0b, %0b)",
        name,
        guard_log.result,
        guard_log.cause,
        safe_err_p,
        safe_err_n
        ));
    expect_cause_copies(name, CAUSE_RUN_STATUS);
    expect_true(u_guard.check_cause[CAUSE_RUN_STATUS] && !u_guard.check_cause_inv[CAUSE_RUN_STATUS],
                $sformatf("%s: check flop and its complemented twin set", name));
    expect_true(
        cause_logged_cycle != 0 && cause_logged_cycle - cause_cycle <= 3, $sformatf(
        "%s: cause logged %0d cycles after the fault", name, cause_logged_cycle - cause_cycle));
    $display("%s: cause 20 logged %0d cycles after the fault", name,
             cause_logged_cycle - cause_cycle);
    steps(int'(HandoffBound));
    expect_true(!exit_seen && !force_seen, $sformatf("%s: no exit and no forced state", name));
    status_stuck_run  = 1'b0;
    status_stuck_busy = 1'b0;
    cause_watch       = -1;
    sticky_cause      = CAUSE_RUN_STATUS;
    clear_log();
    sticky_cause = -1;
    expect_cause_copies($sformatf("%s, after LOG_CLEAR", name), CAUSE_RUN_STATUS);
    apply_reset(3);
    expect_true(
        guard_log.result == RESULT_NONE && guard_log.cause == '0 && !safe_err_p && safe_err_n,
        $sformatf("%s: rst_n clears the cause", name));
  endtask

  // A report that drops to 0 in the windows: cause 20 and the exit, held
  // after the run through LOG_CLEAR until rst_n
  task automatic run_status_run_case(input string name, input bit busy);
    status_fault_window = 3;
    status_fault_busy   = busy;
    clear_monitor();
    watch_cause(CAUSE_RUN_STATUS);
    run_plan(clean_plan(4, 2, 3), FAULT_NONE, STUCK_NONE, 0);
    status_fault_window = -1;
    status_stuck_run    = 1'b0;
    status_stuck_busy   = 1'b0;
    expect_true(
        guard_log.result == RESULT_BIST_FAULT
                && guard_log.cause == (CAUSE_W'(1) << CAUSE_RUN_STATUS) && safe_err_p
                && !safe_err_n,
        $sformatf("%s: result %0d cause 0x%08h", name, guard_log.result, guard_log.cause));
    expect_cause_copies(name, CAUSE_RUN_STATUS);
    expect_true(
        exit_seen && exit_cycle - cause_cycle <= ExitLatencyMax, $sformatf(
        "%s: exit_run %0b, %0d cycles after the fault", name, exit_seen, exit_cycle - cause_cycle));
    $display("%s: cause 20 logged %0d cycles and exit_run %0d cycles after the fault", name,
             cause_logged_cycle - cause_cycle, exit_cycle - cause_cycle);
    expect_true(!force_seen, $sformatf("%s: no forced safe state", name));
    cause_watch  = -1;
    sticky_cause = CAUSE_RUN_STATUS;
    clear_log();
    sticky_cause = -1;
    apply_reset(3);
  endtask

  // Distinct words, so every commit changes the port
  task automatic use_distinct_tp_words();
    tp_enable      = 1'b1;
    tp_words_given = 1'b1;
    for (int i = 0; i < NUM_INTERVALS_MAX; i++) begin
      tp_words[i] = TP_GROUPS'(16'h1111 * (i % 15 + 1)) ^ TP_GROUPS'(i << 12);
    end
  endtask

  task automatic tp_time_and_status_cases();
    plan_t plan;
    use_distinct_tp_words();

    // Fault-free: commits at each interval's first shift, in retries, a
    // re-run, one-pattern intervals and a re-run after the flush, and the
    // clears at the exit
    run_and_check("tp change time: clean run", clean_plan(4, 2, 3));
    plan             = clean_plan(4, 3, 2);
    plan.retry_limit = 2;
    plan.diag_enable = 1'b1;
    plan.mismatch[1] = 4'b0011;
    plan.mismatch[2] = 4'b0111;
    run_and_check("tp change time: retries and a re-run", plan);
    plan             = clean_plan(3, 1, 2);
    plan.retry_limit = 1;
    plan.diag_enable = 1'b1;
    plan.mismatch[2] = 4'b0011;
    run_and_check("tp change time: P = 1, retry and re-run of the last interval", plan);
    train_cut_case("tp change time: abort in a train", FAULT_ABORT_WINDOWS, RESULT_ABORTED,
                   CAUSE_ABORT);
    manufacturing_case("tp change time: manufacturing run", 3, 2, 3, MFG_CLEAN);

    // The right word at the wrong edge
    tp_time_case("tp change before the first shift", clean_plan(4, 2, 3), TP_TIME_EARLY, 4);
    tp_time_case("tp change at the second shift", clean_plan(4, 2, 3), TP_TIME_LATE, 2);
    tp_time_case("tp change in the flush window", clean_plan(3, 2, 3), TP_TIME_FLUSH, 6);
    plan             = clean_plan(4, 3, 4);
    plan.retry_limit = 1;
    plan.mismatch[1] = 4'b0001;
    tp_time_case("tp change in the window a retry abandons", plan, TP_TIME_ABANDONED, -1);
    manufacturing_case("tp change at the second shift of a manufacturing run", 2, 3, 4,
                       MFG_TP_LATE);
    tp_words_given = 1'b0;
    tp_enable      = 1'b0;

    // Run status against the sequencer's state
    run_status_idle_case("run status stuck at 1 with no run", 1'b1, 1'b1);
    run_status_idle_case("run_active report high for one cycle with no run", 1'b0, 1'b0);
    run_status_run_case("run_active report at 0 in a run", 1'b0);
    run_status_run_case("isolated report at 0 in a run", 1'b1);
  endtask

  // An ABORT that meets a commit edge and that the sequencer takes first
  // leaves the port on the word before, which must not be cause 19
  task automatic tp_exit_at_commit_case(input string name, input int window);
    plan_t   plan;
    expect_t expected;
    plan            = clean_plan(4, 2, 3);
    expected        = classify(plan);
    expected.result = RESULT_ABORTED;
    expected.cause  = CAUSE_W'(1) << CAUSE_ABORT;
    expected.error  = 1'b1;
    tp_exit_window  = window;
    clear_monitor();
    run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
    tp_exit_window = -1;
    check_log(name, expected, '1);
    expect_true(exit_seen && !force_seen, $sformatf("%s: exit %0b", name, exit_seen));
    clear_log();
    apply_reset(3);
  endtask

  // Commit lost in the sequencer
  // The sequencer drops both the commit strobe and the change of tp_en, so
  // the port keeps the word before while the guard's copy takes the new one at
  // its own commit edge. Every commit shown changes the port, so the fault
  // must be cause 19 in both rails within three cycles, also at a retry's
  // commit and at the first commit of a manufacturing run.
  task automatic tp_commit_lost_cases();
    plan_t plan;
    use_distinct_tp_words();
    run_and_check("tp commit kept: clean run", clean_plan(4, 2, 3));
    tp_lost_pass = 0;
    tp_time_case("tp commit lost at the third interval", clean_plan(4, 2, 3), TP_TIME_LOST, 4);
    tp_lost_pass = 0;
    tp_time_case("tp commit lost at the first interval", clean_plan(3, 2, 3), TP_TIME_LOST, 0);
    plan             = clean_plan(4, 3, 4);
    plan.retry_limit = 1;
    plan.mismatch[1] = 4'b0001;
    run_and_check("tp commit kept: retry", plan);
    tp_lost_pass = 1;
    tp_time_case("tp commit lost at a retry", plan, TP_TIME_LOST, 3);
    tp_lost_pass = 0;
    tp_exit_at_commit_case("ABORT at a commit edge, taken before the commit", 4);
    tp_words_given = 1'b0;
    manufacturing_case("tp commit lost at the first manufacturing interval", 2, 3, 4, MFG_TP_LOST);
    tp_enable = 1'b0;
  endtask

  // LOG_CLEAR while the backstop counts
  // The sequencer ends the run in the guard's view while the partition is
  // still clamped and rh_req never rises, so the result is final and the
  // register file's run lock has dropped. A LOG_CLEAR in the count must keep
  // RESULT, CAUSE and the error pair, and the safe state must still come at the
  // backstop's bound from the run end.
  task automatic backstop_clear_case(input string name, input int unsigned clear_delay);
    result_e                   result;
    logic        [CAUSE_W-1:0] cause;
    int unsigned               waited;
    set_config(4, 2, 3, 0, 1'b0);
    clear_monitor();
    start_run();
    quiesce(8);
    steps(4);
    seq_events.run_active = 1'b0;
    seq_state             = SEQ_IDLE;
    step();
    waited = 1;
    for (int unsigned wait_cycle = 0; wait_cycle < clear_delay; wait_cycle++) begin
      step();
      waited++;
      expect_true(guard_log.result == RESULT_RUNNING || guard_log.run_lock, $sformatf(
                  "%s: run lock open %0d cycles after the run end", name, waited));
    end
    result = guard_log.result;
    cause  = guard_log.cause;
    expect_true(
        result == RESULT_BIST_FAULT && cause != '0 && safe_err_p && !safe_err_n
                && !guard_force.force_safe,
        $sformatf(
        "%s: result %0d cause 0x%08h pair (%0b, %0b) before the clear",
        name,
        result,
        cause,
        safe_err_p,
        safe_err_n
        ));
    cmd.log_clear = 1'b1;
    step();
    waited++;
    for (int unsigned wait_cycle = 0; wait_cycle < 3; wait_cycle++) begin
      step();
      waited++;
      expect_true(safe_err_p && !safe_err_n, $sformatf(
                  "%s: error pair (%0b, %0b) after the clear", name, safe_err_p, safe_err_n));
    end
    expect_true(
        guard_log.result == result && guard_log.cause == cause && guard_log.error, $sformatf(
        "%s: the clear changed result %0d cause 0x%08h", name, guard_log.result, guard_log.cause));
    while (!guard_force.force_safe && waited < GUARD_BACKSTOP_CYCLES + 20) begin
      step();
      waited++;
      expect_true(
          guard_log.run_lock && guard_log.result != RESULT_RUNNING, $sformatf(
          "%s: run lock %0b result %0d in the count", name, guard_log.run_lock, guard_log.result));
    end
    expect_true(guard_force.force_safe, $sformatf("%s: safe state forced", name));
    expect_true(waited >= GUARD_BACKSTOP_CYCLES && waited + 1 <= HandoffBound, $sformatf(
                "%s: forced %0d cycles after the run end", name, waited));
    $display("%s: force_safe %0d cycles after the run end", name, waited);
    steps(4);
    expect_safe_log(name);
    isol_status.busy         = 1'b0;
    isol_status.all_accepted = 1'b0;
    isol_state               = ISOL_IDLE;
    occ_state                = OCC_FUNCTIONAL;
    apply_reset(3);
  endtask

  // Run lock through the count with the busy flag low
  // The run ends in the guard's view while the partition is still clamped,
  // and the isolation unit's busy flag drops with it, as a broken isolation
  // unit can leave it. The lock must still hold through the backstop's count
  // and then in the safe state.
  task automatic backstop_busy_low_case();
    int unsigned waited;
    set_config(4, 2, 3, 0, 1'b0);
    clear_monitor();
    start_run();
    quiesce(8);
    steps(4);
    seq_events.run_active = 1'b0;
    seq_state             = SEQ_IDLE;
    isol_status.busy      = 1'b0;
    waited                = 0;
    while (!guard_force.force_safe && waited < GUARD_BACKSTOP_CYCLES + 20) begin
      step();
      waited++;
      expect_true(guard_log.result == RESULT_RUNNING || guard_log.run_lock, $sformatf(
                  "busy flag low in the count: run lock open %0d cycles after the run end", waited
                  ));
    end
    expect_true(guard_force.force_safe, "busy flag low in the count: safe state forced");
    steps(4);
    expect_true(guard_log.run_lock && guard_log.result == RESULT_BIST_FAULT, $sformatf(
                "busy flag low in the count: run lock %0b result %0d in the safe state",
                guard_log.run_lock,
                guard_log.result
                ));
    isol_status.all_accepted = 1'b0;
    isol_state               = ISOL_IDLE;
    occ_state                = OCC_FUNCTIONAL;
    apply_reset(3);
  endtask

  // Run lock term of the isolation sequence
  // The backstop's lock follows the isolation unit's busy flag one edge later,
  // except in the two done states, where the partition is released. The
  // sequence is driven with no run, so the checker's run rules are off.
  task automatic backstop_isol_term_case();
    isol_state_e states  [4];
    logic        expected[4];
    states   = '{ISOL_QUIESCE, ISOL_ACTIVE, ISOL_EXIT_DONE, ISOL_CANCEL_DONE};
    expected = '{1'b1, 1'b1, 1'b0, 1'b0};
    $assertoff;
    foreach (states[i]) begin
      isol_status.busy = 1'b1;
      isol_state       = states[i];
      steps(2);
      expect_true(u_guard.u_backstop.backstop_run_lock_q == expected[i], $sformatf(
                  "isolation %s busy: backstop run lock %0b",
                  states[i].name(),
                  u_guard.u_backstop.backstop_run_lock_q
                  ));
    end
    isol_status.busy = 1'b0;
    isol_state       = ISOL_IDLE;
    steps(2);
    expect_true(!u_guard.u_backstop.backstop_run_lock_q, "isolation idle: backstop run lock clear");
    apply_reset(3);
    $asserton;
  endtask

  // Run ended by an OTP timeout
  // exit_run comes after WDOG_OTP and within the exit latency from START, and
  // the exit leaves a BIST fault with cause 5 alone and no forced safe state.
  task automatic expect_otp_timeout_end(input string name, input longint unsigned start_edge,
                                        input int unsigned limit);
    expect_true(
        exit_seen && exit_cycle - start_edge > longint'(limit)
                && exit_cycle - start_edge <= longint'(limit) + ExitLatencyMax + 2,
        $sformatf(
        "%s: exit_run %0d cycles after START with WDOG_OTP %0d, seen %0b",
        name,
        exit_cycle - start_edge,
        limit,
        exit_seen
        ));
    exit_sequence(STUCK_NONE);
    expect_true(
        guard_log.result == RESULT_BIST_FAULT
                && guard_log.cause == (CAUSE_W'(1) << CAUSE_TIMEOUT_OTP)
                && safe_err_p && !safe_err_n && guard_log.error,
        $sformatf("%s: result %0d cause 0x%08h", name, guard_log.result, guard_log.cause));
    expect_true(!force_seen, $sformatf("%s: no forced safe state", name));
  endtask

  task automatic otp_carried_run(input string name, input int unsigned limit);
    longint unsigned start_edge;
    cfg.wdog_otp = WDOG_W'(limit);
    clear_monitor();
    start_run();
    start_edge = cycle;
    quiesce(4);
    while (!exit_seen && cycle - start_edge < longint'(limit) + 20) step();
    if (exit_seen) $display("%s: exit_run %0d cycles after START", name, exit_cycle - start_edge);
    expect_otp_timeout_end(name, start_edge, limit);
    clear_log();
  endtask

  // Run started with an OTP read that is not answered
  // The read is issued once the ports have accepted; issue_edge is its
  // request edge.
  task automatic start_run_read_unanswered(output longint unsigned issue_edge);
    start_run();
    quiesce(4);
    store_status.otp_issue = 1'b1;
    store_status.otp_wait  = 1'b1;
    step();
    issue_edge             = cycle;
    store_status.otp_issue = 1'b0;
  endtask

  // OTP read left unanswered by the run before
  // The port has no tag, so a run that starts while a read of an earlier run
  // is outstanding waits for it. That wait is the new run's, and its WDOG_OTP
  // counts from the run's start, also when the read has already timed out in
  // the run before.
  task automatic otp_carried_cases();
    longint unsigned issue_edge;

    // The header read is never answered: cause 5 WDOG_OTP after the request
    set_config(1, 2, 4, 0, 1'b0);
    cfg.wdog_otp = 16'd100;
    clear_monitor();
    start_run_read_unanswered(issue_edge);
    while (!exit_seen && cycle - issue_edge < 120) step();
    expect_true(exit_seen && guard_log.cause == (CAUSE_W'(1) << CAUSE_TIMEOUT_OTP), $sformatf(
                "unanswered header read: cause 0x%08h", guard_log.cause));
    exit_sequence(STUCK_NONE);
    clear_log();

    // Every later run waits for the same read and times out from its own start
    set_config(1, 2, 4, 0, 1'b0);
    otp_carried_run("read of the run before, WDOG_OTP 1024", 1024);
    otp_carried_run("read of the run before, WDOG_OTP 300", 300);
    store_status.otp_wait = 1'b0;
    apply_reset(3);

    // A read of the run before that is answered within its own WDOG_OTP is
    // no timeout of the next run, which then reads as usual
    set_config(1, 2, 4, 0, 1'b0);
    cfg.wdog_otp = 16'd150;
    clear_monitor();
    abort_with_read_outstanding("abort with a read outstanding", issue_edge);
    clear_monitor();
    start_run();
    quiesce(4);
    while (cycle - issue_edge < 148) step();
    store_status.otp_wait = 1'b0;
    step();
    for (int unsigned read = 0; read < 12; read++) begin
      store_status.otp_issue = 1'b1;
      store_status.otp_wait  = 1'b1;
      step();
      store_status.otp_issue = 1'b0;
      steps(2);
      store_status.otp_wait = 1'b0;
      step();
    end
    steps(200);
    expect_true(!exit_seen && guard_log.cause == '0, $sformatf(
                "read of the run before answered in time: cause 0x%08h", guard_log.cause));
    apply_reset(3);

    for (int offset = -4; offset <= 8; offset++) otp_carried_start_case(offset);
  endtask

  // Run aborted with an OTP read left outstanding
  // The log is cleared after the exit.
  task automatic abort_with_read_outstanding(input string name, output longint unsigned issue_edge);
    start_run_read_unanswered(issue_edge);
    steps(10);
    cmd.abort = 1'b1;
    steps(int'(ExitLatencyMax));
    exit_sequence(STUCK_NONE);
    expect_true(guard_log.result == RESULT_ABORTED, $sformatf(
                "%s: first run result %0d", name, guard_log.result));
    clear_log();
  endtask

  // START around the carried read's own bound
  // The read of an aborted run is never answered, and the next START comes
  // offset cycles from the edge at which that read has waited WDOG_OTP. The
  // read is not timed between runs, so the log stays clear for the START. The
  // new run logs nothing until its own WDOG_OTP has passed from START, and
  // times out at that bound, wherever the old count stood.
  task automatic otp_carried_start_case(input int offset);
    localparam int unsigned Limit = 100;
    longint unsigned issue_edge;
    longint unsigned start_edge;
    bit              log_clear_between;
    string           name;
    name = $sformatf("START %0d cycles from the carried read's bound", offset);
    set_config(1, 2, 4, 0, 1'b0);
    cfg.wdog_otp = WDOG_W'(Limit);
    clear_monitor();

    abort_with_read_outstanding(name, issue_edge);

    // Log between the runs
    log_clear_between = 1'b1;
    while (cycle + 1 < issue_edge + longint'(Limit) + longint'(offset)) begin
      step();
      if (guard_log.result != RESULT_NONE || guard_log.error) log_clear_between = 1'b0;
    end
    expect_true(
        log_clear_between && !exit_seen, $sformatf(
        "%s: log between the runs, result %0d cause 0x%08h", name, guard_log.result, guard_log.cause
        ));

    // Next run, the read still unanswered
    watch_cause(CAUSE_TIMEOUT_OTP);
    cmd.start = 1'b1;
    step();
    start_edge            = cycle;
    seq_events.run_active = 1'b1;
    seq_state             = SEQ_ENTRY;
    isol_state            = ISOL_QUIESCE;
    quiesce(4);
    while (!exit_seen && cycle - start_edge < longint'(Limit) + 20) step();
    $display("%s: cause 5 logged %0d and exit_run %0d cycles after START", name,
             longint'(cause_logged_cycle) - longint'(start_edge), exit_cycle - start_edge);
    expect_true(cause_logged_cycle > start_edge + longint'(Limit), $sformatf(
                "%s: cause 5 logged %0d cycles after START with WDOG_OTP %0d",
                name,
                longint'(cause_logged_cycle) - longint'(start_edge),
                Limit
                ));
    expect_otp_timeout_end(name, start_edge, Limit);
    cause_watch = -1;
    apply_reset(3);
  endtask

  // Wait for every port to be back in run before the request
  // uvl_isol reports the wait on ready_wait, from IDLE with the entry
  // request high. The Q-channel watchdog bounds it by WDOG_QCH and restarts
  // for the answer wait when QREQn falls. A timeout there ends the run with
  // cause 4 and no request, like a quiesce cancel, so the backstop has
  // nothing to force.
  task automatic ready_wait_start();
    clear_monitor();
    step();
    cmd.start = 1'b1;
    step();
    seq_events.run_active  = 1'b1;
    seq_state              = SEQ_ENTRY;
    isol_state             = ISOL_IDLE;
    isol_status.ready_wait = 1'b1;
  endtask

  task automatic ready_wait_cancel(input bit qch_exit);
    step();
    seq_state = qch_exit ? SEQ_EXIT : SEQ_CANCEL;
    steps(2);
    isol_status.ready_wait = 1'b0;
    isol_status.busy       = 1'b1;
    isol_status.cancelled  = 1'b1;
    isol_state             = ISOL_CANCEL_DONE;
    steps(2);
    seq_events.run_active = 1'b0;
    seq_state             = SEQ_IDLE;
    step();
    isol_status.busy      = 1'b0;
    isol_status.cancelled = 1'b0;
    isol_state            = ISOL_IDLE;
  endtask

  task automatic ready_wait_cases();
    longint unsigned wait_start;

    // A ready wait and an answer wait of exactly WDOG_QCH each pass, and
    // the progress watchdog is held through both
    set_config(1, 2, 4, 0, 1'b0);
    cfg.wdog_qch      = 16'd60;
    cfg.wdog_progress = 16'd64;
    ready_wait_start();
    steps(60);
    isol_status.ready_wait = 1'b0;
    isol_status.qch_wait   = 1'b1;
    isol_state             = ISOL_QUIESCE;
    isol_status.busy       = 1'b1;
    steps(60);
    isol_status.qch_wait     = 1'b0;
    isol_status.all_accepted = 1'b1;
    isol_state               = ISOL_ACTIVE;
    seq_state                = SEQ_SHIFT;
    seq_events.progress      = 1'b1;
    steps(8);
    expect_true(!exit_seen && guard_log.cause == '0, $sformatf(
                "ready wait and answer wait of WDOG_QCH each: cause 0x%08h", guard_log.cause));
    apply_reset(3);

    // A port still out of run after WDOG_QCH: cause 4, no request, no
    // forced safe state, and the error set as for any BIST fault
    set_config(1, 2, 4, 0, 1'b0);
    cfg.wdog_qch      = 16'd60;
    cfg.wdog_progress = 16'd64;
    ready_wait_start();
    wait_start = cycle;
    while (!exit_seen && cycle - wait_start < 80) step();
    if (exit_seen) begin
      $display("ready wait timeout: exit_run %0d cycles after the wait passed WDOG_QCH",
               exit_cycle - (wait_start + 60));
    end
    expect_true(
        exit_seen && guard_log.cause == (CAUSE_W'(1) << CAUSE_TIMEOUT_QCH)
                && guard_seq.qch_timeout && exit_cycle > wait_start + 60
                && exit_cycle - (wait_start + 60) <= ExitLatencyMax,
        $sformatf(
        "ready wait timeout: exit %0b at %0d, cause 0x%08h, qch_timeout %0b",
        exit_seen,
        exit_cycle - wait_start,
        guard_log.cause,
        guard_seq.qch_timeout
        ));
    ready_wait_cancel(1'b1);
    steps(int'(GUARD_BACKSTOP_CYCLES) + 40);
    expect_true(!force_seen, "ready wait timeout: no forced safe state");
    expect_true(
        guard_log.result == RESULT_BIST_FAULT
                && guard_log.cause == (CAUSE_W'(1) << CAUSE_TIMEOUT_QCH)
                && safe_err_p && !safe_err_n && guard_log.error && !guard_log.run_lock,
        $sformatf(
        "ready wait timeout: result %0d cause 0x%08h lock %0b",
        guard_log.result,
        guard_log.cause,
        guard_log.run_lock
        ));
    clear_log();

    // An abort in the ready wait ends the run as aborted with cause 18
    set_config(1, 2, 4, 0, 1'b0);
    cfg.wdog_qch = 16'd60;
    ready_wait_start();
    steps(20);
    cmd.abort = 1'b1;
    steps(int'(ExitLatencyMax));
    expect_true(exit_seen && !guard_seq.qch_timeout, "abort in the ready wait: exit_run");
    ready_wait_cancel(1'b0);
    steps(int'(GUARD_BACKSTOP_CYCLES) + 40);
    expect_true(!force_seen, "abort in the ready wait: no forced safe state");
    expect_true(
        guard_log.result == RESULT_ABORTED
                && guard_log.cause == (CAUSE_W'(1) << CAUSE_ABORT_EARLY)
                && safe_err_p && !safe_err_n,
        $sformatf(
        "abort in the ready wait: result %0d cause 0x%08h", guard_log.result, guard_log.cause));
    clear_log();
  endtask

  // Run record and idle check
  // RESULT may read pass, intermittent or complete only with both forms of
  // the run record set, and must leave running at most GUARD_IDLE_CYCLES + 2
  // cycles after the sequencer and the isolation unit have both gone idle.
  // already is the number of cycles that both units have been idle, with
  // RESULT running, at the call.
  task automatic idle_bound_check(input string name, input int unsigned already);
    int unsigned waited;
    waited = already;
    while (guard_log.result == RESULT_RUNNING && waited < GUARD_IDLE_CYCLES + 8) begin
      step();
      waited++;
    end
    $display("%s: RESULT left running %0d cycles after both units were idle", name, waited);
    expect_true(guard_log.result == RESULT_BIST_FAULT, $sformatf(
                "%s: result %0d after the idle bound", name, guard_log.result));
    expect_true(waited >= GUARD_IDLE_CYCLES && waited <= GUARD_IDLE_CYCLES + 2, $sformatf(
                "%s: RESULT left running %0d cycles after both units were idle", name, waited));
    step();
    expect_true(guard_log.cause[CAUSE_RUN_RECORD], $sformatf(
                "%s: cause 0x%08h one cycle later", name, guard_log.cause));
    step();
    expect_true(safe_err_p && !safe_err_n && guard_log.error, $sformatf(
                "%s: error pair (%0b, %0b) two cycles later", name, safe_err_p, safe_err_n));
  endtask

  // Cause 21 is held until rst_n: LOG_CLEAR logs it again with the pair kept
  // set, RESULT stays other than none, and only the reset clears it
  task automatic held_run_record_clear(input string name);
    sticky_cause = CAUSE_RUN_RECORD;
    clear_log();
    sticky_cause = -1;
    expect_true(guard_log.result != RESULT_NONE, $sformatf("%s: START still blocked", name));
    apply_reset(3);
    expect_true(
        guard_log.result == RESULT_NONE && guard_log.cause == '0 && !safe_err_p && safe_err_n,
        $sformatf("%s: rst_n clears cause 21", name));
  endtask

  typedef enum int {
    RECORD_NONE,
    RECORD_A_SET,
    RECORD_B_SET,
    RECORD_A_LOST,
    RECORD_B_LOST
  } record_fault_e;

  task automatic force_record(input record_fault_e fault);
    case (fault)
      RECORD_A_SET:  force u_guard.u_log.log_record_q = 1'b1;
      RECORD_B_SET:  force u_guard.u_shadow.shadow_record_inv_q = 1'b0;
      RECORD_A_LOST: force u_guard.u_log.log_record_q = 1'b0;
      RECORD_B_LOST: force u_guard.u_shadow.shadow_record_inv_q = 1'b1;
      default:       ;
    endcase
  endtask

  task automatic release_record();
    release u_guard.u_log.log_record_q;
    release u_guard.u_shadow.shadow_record_inv_q;
  endtask

  // One form set with no run: cause 21 and BIST fault with no exit, held
  // after the forced value has gone
  task automatic record_set_idle_case(input string name, input record_fault_e fault);
    $assertoff;
    apply_reset(3);
    step();
    force_record(fault);
    steps(4);
    release_record();
    steps(4);
    expect_true(
        guard_log.result == RESULT_BIST_FAULT
                && guard_log.cause == (CAUSE_W'(1) << CAUSE_RUN_RECORD) && safe_err_p
                && !safe_err_n && !good_seen,
        $sformatf("%s: result %0d cause 0x%08h", name, guard_log.result, guard_log.cause));
    expect_true(!exit_seen && !force_seen, $sformatf("%s: no exit and no forced state", name));
    expect_true(!undefined_seen, $sformatf("%s: RESULT read a code outside the table", name));
    held_run_record_clear(name);
    $asserton;
  endtask

  // One form lost through a clean run: the run never reads pass
  task automatic record_lost_run_case(input string name, input record_fault_e fault);
    $assertoff;
    apply_reset(3);
    force_record(fault);
    run_plan(clean_plan(3, 2, 3), FAULT_NONE, STUCK_NONE, 0);
    steps(4);
    release_record();
    expect_true(
        guard_log.result == RESULT_BIST_FAULT && guard_log.cause == (CAUSE_W'(1) << CAUSE_RUN_RECORD)
                && safe_err_p && !safe_err_n && !good_seen,
        $sformatf(
        "%s: result %0d cause 0x%08h, a good code seen %0b",
        name,
        guard_log.result,
        guard_log.cause,
        good_seen
        ));
    expect_true(!undefined_seen, $sformatf("%s: RESULT read a code outside the table", name));
    held_run_record_clear(name);
    $asserton;
  endtask

  // One form lost after a clean run has read pass: cause 21 and BIST fault,
  // logged with no exit order, because no run is in progress
  task automatic record_lost_after_run_case(input string name, input record_fault_e fault);
    $assertoff;
    apply_reset(3);
    run_plan(clean_plan(2, 2, 3), FAULT_NONE, STUCK_NONE, 0);
    steps(4);
    expect_true(guard_log.result == RESULT_PASS, $sformatf(
                "%s: result %0d after the clean run", name, guard_log.result));
    clear_monitor();
    force_record(fault);
    steps(4);
    release_record();
    steps(4);
    expect_true(
        guard_log.result == RESULT_BIST_FAULT
                && guard_log.cause == (CAUSE_W'(1) << CAUSE_RUN_RECORD) && safe_err_p
                && !safe_err_n,
        $sformatf("%s: result %0d cause 0x%08h", name, guard_log.result, guard_log.cause));
    expect_true(!exit_seen && !force_seen, $sformatf("%s: no exit and no forced state", name));
    expect_true(!undefined_seen, $sformatf("%s: RESULT read a code outside the table", name));
    held_run_record_clear(name);
    $asserton;
  endtask

  // One bit of RESULT towards the register file, or one gate of a good code,
  // stuck before any run, in a failing run and after it: never a good code,
  // and the run lock holds while the sequencer is out of idle
  typedef enum int {
    RESULT_NODE_BIT,
    RESULT_NODE_GOOD_A,
    RESULT_NODE_GOOD_B
  } result_node_e;

  task automatic force_result_node(input result_node_e node, input int unsigned bit_index,
                                   input bit level);
    case (node)
      RESULT_NODE_GOOD_A: force u_guard.u_log.log_result_good = 1'b1;
      RESULT_NODE_GOOD_B: force u_guard.u_shadow.shadow_result_good = 1'b1;
      default:
      case (bit_index)
        0:       force u_guard.u_log.log_result[0] = level;
        1:       force u_guard.u_log.log_result[1] = level;
        2:       force u_guard.u_log.log_result[2] = level;
        default: force u_guard.u_log.log_result[3] = level;
      endcase
    endcase
  endtask

  task automatic release_result_nodes();
    release u_guard.u_log.log_result_good;
    release u_guard.u_shadow.shadow_result_good;
    release u_guard.u_log.log_result[0];
    release u_guard.u_log.log_result[1];
    release u_guard.u_log.log_result[2];
    release u_guard.u_log.log_result[3];
  endtask

  task automatic result_node_case(input result_node_e node, input int unsigned bit_index,
                                  input bit level);
    string name;
    plan_t plan;
    name = $sformatf("RESULT node %0d bit %0d stuck at %0b", node, bit_index, level);
    $assertoff;
    apply_reset(3);
    force_result_node(node, bit_index, level);
    steps(4);
    if (node == RESULT_NODE_BIT) begin
      expect_true(guard_log.result[bit_index] == level, $sformatf("%s: not applied", name));
    end
    plan             = clean_plan(3, 2, 3);
    plan.mismatch[1] = 4'b0001;
    run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
    steps(4);
    expect_true(!good_seen, $sformatf("%s: a good code read", name));
    expect_true(!lock_open_seen, $sformatf("%s: run lock open in the run", name));
    step();
    cmd.log_clear = 1'b1;
    steps(4);
    expect_true(!good_seen, $sformatf("%s: a good code read after LOG_CLEAR", name));
    release_result_nodes();
    apply_reset(3);
    $asserton;
  endtask

  task automatic run_record_cases();
    plan_t plan;

    // Logged flag stuck at 1 from reset: no good code before a run or after
    // LOG_CLEAR, and a clean run still reads pass
    $assertoff;
    apply_reset(3);
    force u_guard.u_log.log_logged_q = 1'b1;
    steps(4);
    expect_true(guard_log.result == RESULT_BIST_FAULT && !good_seen, $sformatf(
                "logged flag stuck at 1: result %0d before any run", guard_log.result));
    run_plan(clean_plan(2, 2, 3), FAULT_NONE, STUCK_NONE, 0);
    expect_true(guard_log.result == RESULT_PASS, $sformatf(
                "logged flag stuck at 1: result %0d after a clean run", guard_log.result));
    step();
    cmd.log_clear = 1'b1;
    steps(4);
    expect_true(guard_log.result == RESULT_BIST_FAULT && guard_log.cause == '0, $sformatf(
                "logged flag stuck at 1: result %0d cause 0x%08h after LOG_CLEAR",
                guard_log.result,
                guard_log.cause
                ));
    release u_guard.u_log.log_logged_q;
    apply_reset(3);
    $asserton;

    // Ending flop stuck at 1 from reset and from the third window: the log
    // ends the run at once and the second form does not, so no cycle reads a
    // good code, and the second copy orders the exit that the log no longer
    // gives, so the run ends with the handoff and no forced state
    for (int from_window = -1; from_window <= 2; from_window += 3) begin
      $assertoff;
      apply_reset(3);
      if (from_window < 0) force u_guard.u_log.log_ending_q = 1'b1;
      ending_fault_window = from_window;
      run_plan(clean_plan(4, 2, 3), FAULT_NONE, STUCK_NONE, 0);
      ending_fault_window = -1;
      steps(4);
      expect_true(
          !good_seen && guard_log.result == RESULT_BIST_FAULT
                  && guard_log.cause[CAUSE_RUN_RECORD] && safe_err_p && !safe_err_n,
          $sformatf(
          "ending flop stuck at 1 from window %0d: result %0d cause 0x%08h, a good code seen %0b",
          from_window,
          guard_log.result,
          guard_log.cause,
          good_seen
          ));
      expect_true(exit_seen && !force_seen, $sformatf(
                  "ending flop stuck at 1 from window %0d: exit %0b, forced state %0b",
                  from_window,
                  exit_seen,
                  force_seen
                  ));
      if (from_window >= 0) begin
        expect_true(exit_cycle - cause_cycle <= ExitLatencyMax, $sformatf(
                    "ending flop stuck at 1 from window %0d: exit_run %0d cycles after the fault",
                    from_window,
                    exit_cycle - cause_cycle
                    ));
      end
      release u_guard.u_log.log_ending_q;
      apply_reset(3);
      $asserton;
    end

    // Ending flop stuck at 0, the self-fault campaign's reset pin: the run
    // never ends in the log, and RESULT leaves running at the idle bound
    $assertoff;
    apply_reset(3);
    force u_guard.u_log.log_ending_q = 1'b0;
    run_plan(clean_plan(2, 2, 3), FAULT_NONE, STUCK_NONE, 0);
    // exit_sequence leaves both units idle for six cycles
    idle_bound_check("ending flop stuck at 0", 6);
    expect_true(!good_seen && !force_seen, "ending flop stuck at 0: no good code, no forced state");
    held_run_record_clear("ending flop stuck at 0");
    release u_guard.u_log.log_ending_q;
    apply_reset(3);
    run_and_check("clean run after the ending flop is released", clean_plan(2, 2, 3));
    $asserton;

    // Running flag stuck at 1 from reset, with no run: logged like any BIST
    // fault outside a run
    $assertoff;
    apply_reset(3);
    force u_guard.u_log.log_running_q = 1'b1;
    step();
    idle_bound_check("running flag stuck at 1", 1);
    steps(int'(HandoffBound));
    expect_true(!force_seen && !good_seen, "running flag stuck at 1: no forced state");
    release u_guard.u_log.log_running_q;
    held_run_record_clear("running flag stuck at 1");
    $asserton;

    // Each form alone
    record_set_idle_case("first form set with no run", RECORD_A_SET);
    record_set_idle_case("second form set with no run", RECORD_B_SET);
    record_lost_run_case("first form lost in a clean run", RECORD_A_LOST);
    record_lost_run_case("second form lost in a clean run", RECORD_B_LOST);
    record_lost_after_run_case("first form lost after a clean run", RECORD_A_LOST);
    record_lost_after_run_case("second form lost after a clean run", RECORD_B_LOST);

    // RESULT bits and the good-code gates
    for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
      result_node_case(RESULT_NODE_BIT, bit_index, 1'b0);
      result_node_case(RESULT_NODE_BIT, bit_index, 1'b1);
    end
    result_node_case(RESULT_NODE_GOOD_A, 0, 1'b1);
    result_node_case(RESULT_NODE_GOOD_B, 0, 1'b1);

    // Fault-free runs never raise cause 21: a quiesce cancel, a diagnostic
    // re-run, a manufacturing run and a wake-up timeout after the handoff
    plan = clean_plan(3, 2, 3);
    run_fault("no idle fault in a quiesce cancel", plan, FAULT_ABORT_QUIESCE, 0, RESULT_ABORTED,
              CAUSE_W'(1) << CAUSE_ABORT_EARLY, 1'b1);
    plan.diag_enable = 1'b1;
    plan.mismatch[1] = 4'b0001;
    rerun_case("no idle fault in a diagnostic re-run", plan);
    manufacturing_case("no idle fault in a manufacturing run", 2, 2, 3, MFG_CLEAN);
    apply_reset(3);
  endtask

  function automatic plan_t random_plan();
    plan_t plan;
    plan = clean_plan($urandom_range(1, 16), $urandom_range(1, 3), $urandom_range(1, 5));
    plan.retry_limit = $urandom_range(0, 3);
    plan.stop_on_fail = 1'($urandom_range(0, 1));
    plan.diag_enable = 1'($urandom_range(0, 1));
    plan.no_table = 16'($urandom) & 16'($urandom);
    for (int i = 0; i < NUM_INTERVALS_MAX; i++) begin
      for (int a = 0; a < 4; a++) plan.mismatch[i][a] = $urandom_range(0, 5) == 0;
    end
    return plan;
  endfunction

  // Test sequence
  initial begin
    plan_t plan;
    expect_t expected;
    int unsigned rail_causes[9] = '{
        CAUSE_OTP_UNCORRECTABLE,
        CAUSE_OTP_HEADER,
        CAUSE_RECORD_INDEX,
        CAUSE_ONEHOT,
        CAUSE_PRPG_PARITY,
        CAUSE_MISR_PARITY,
        CAUSE_CONFIG_PAIR,
        CAUSE_CLKB_PHASE,
        CAUSE_TEST_POINT
    };

    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    $display("tb_guard: seed %0d", seed);
    if (!(TestCase inside {"", "runs", "idle", "watchdogs", "forced", "reset", "manufacturing",
                           "test_points", "stuck", "rerun", "rails", "stimulus", "random",
                           "tp_commit_lost", "log_clear_backstop", "run_record",
                           "backstop_lock", "topup", "topup_fold", "topup_length",
                           "topup_slots", "topup_flush", "topup_toggle", "stream_wait",
                           "otp_carried", "ready_wait"})) begin
      $display("FAIL: no case %s", TestCase);
      $fatal(1);
    end
    drive_idle();
    set_config(2, 2, 4, 0, 1'b0);
    apply_reset(5);

    // Start in the first cycle after reset, clean run
    if (TestCase inside {"", "runs"}) begin
      cmd.start = 1'b1;
      step();
      seq_events.run_active = 1'b1;
      expect_true(guard_log.result == RESULT_RUNNING,
                  "running right after a start at reset release");
      steps(3);
      seq_events.run_active = 1'b0;
      steps(4);
      // That start had no run behind it, so a run that ends without a flush is a count fault
      expect_true(guard_log.result == RESULT_BIST_FAULT && guard_log.cause[CAUSE_COUNT],
                  "a run that ends without its windows is a count fault");
      clear_log();

      run_and_check("clean run", clean_plan(3, 2, 4));
      run_and_check("clean run 16 x 1", clean_plan(16, 1, 2));

      plan             = clean_plan(4, 2, 3);
      plan.mismatch[1] = 4'b0001;
      run_and_check("mismatch without retries", plan);

      plan.retry_limit = 2;
      run_and_check("mismatch then match", plan);

      plan.mismatch[2] = 4'b0111;
      run_and_check("retries exhausted, continue", plan);

      plan.stop_on_fail = 1'b1;
      run_and_check("retries exhausted, stop", plan);

      plan             = clean_plan(3, 2, 3);
      plan.retry_limit = 1;
      plan.mismatch[2] = 4'b0001;
      run_and_check("last interval retried after the flush", plan);

      // Stuck index bit 3 in a 16-interval run
      plan             = clean_plan(16, 2, 2);
      plan.index_stuck = 1'b1;
      run_fault("stuck index", plan, FAULT_NONE, 0, RESULT_BIST_FAULT,
                CAUSE_W'(1) << CAUSE_RECORD_INDEX, 1'b1);
      plan.tag_stuck = 1'b1;
      run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
      expect_true(guard_log.result == RESULT_BIST_FAULT && guard_log.cause[CAUSE_RECORD_INDEX],
                  "stuck index with stuck tag: BIST fault with the index cause");
      clear_log();

      // Aborts and the other aborted causes
      plan = clean_plan(4, 2, 3);
      run_fault("abort in the windows", plan, FAULT_ABORT_WINDOWS, 3, RESULT_ABORTED,
                CAUSE_W'(1) << CAUSE_ABORT, 1'b1);
      run_fault("abort in quiesce", plan, FAULT_ABORT_QUIESCE, 0, RESULT_ABORTED,
                CAUSE_W'(1) << CAUSE_ABORT_EARLY, 1'b1);
      run_fault("deny", plan, FAULT_DENY, 0, RESULT_ABORTED, CAUSE_W'(1) << CAUSE_QDENY, 1'b1);
      run_fault("droop abort", plan, FAULT_DROOP, 2, RESULT_ABORTED, CAUSE_W'(1) << CAUSE_DROOP,
                1'b1);
      run_fault("abort with a parity fault", plan, FAULT_ABORT_AND_PARITY, 2, RESULT_ABORTED,
                (CAUSE_W'(1) << CAUSE_ABORT) | (CAUSE_W'(1) << CAUSE_PRPG_PARITY), 1'b1);

      // BIST faults inside a run
      run_fault("phase error in a run", plan, FAULT_PHASE, 2, RESULT_BIST_FAULT,
                CAUSE_W'(1) << CAUSE_CLKB_PHASE, 1'b1);
      run_fault("configuration copy in a run", plan, FAULT_CONFIG, 3, RESULT_BIST_FAULT,
                CAUSE_W'(1) << CAUSE_CONFIG_PAIR, 1'b1);
      run_fault("short window", plan, FAULT_SHORT_WINDOW, 3, RESULT_BIST_FAULT,
                CAUSE_W'(1) << CAUSE_COUNT, 1'b1);
      run_fault("missing capture", plan, FAULT_MISSING_CAPTURE, 1, RESULT_BIST_FAULT,
                CAUSE_W'(1) << CAUSE_COUNT, 1'b1);
      run_fault("run ends early", plan, FAULT_EARLY_END, 5, RESULT_BIST_FAULT,
                CAUSE_W'(1) << CAUSE_COUNT, 1'b0);
      run_fault("extra pattern in an interval", plan, FAULT_EXTRA_WINDOW, 3, RESULT_BIST_FAULT,
                CAUSE_W'(1) << CAUSE_COUNT, 1'b1);
      run_fault("flush never reported", plan, FAULT_NO_FLUSH, 0, RESULT_BIST_FAULT,
                CAUSE_W'(1) << CAUSE_COUNT, 1'b0);
      run_fault("window that never ends", plan, FAULT_RUNAWAY_SHIFT, 3, RESULT_BIST_FAULT,
                CAUSE_W'(1) << CAUSE_COUNT, 1'b1);
      run_fault("interval that never ends", plan, FAULT_RUNAWAY_CAPTURE, 3, RESULT_BIST_FAULT,
                CAUSE_W'(1) << CAUSE_COUNT, 1'b1);
      run_fault("progress strobes without pulses", plan, FAULT_NO_PULSES, 3, RESULT_BIST_FAULT,
                CAUSE_W'(1) << CAUSE_TIMEOUT_PROGRESS, 1'b1);
      expect_true(exit_cycle - cause_cycle <= GUARD_PULSE_CYCLES + ExitLatencyMax, $sformatf(
                  "progress strobes without pulses: exit %0d cycles after the stall began",
                  exit_cycle - cause_cycle
                  ));

      // run_active left high after the handoff
      stale_run_ended = 1'b0;
      run_plan(plan, FAULT_NONE, STUCK_SEQ_ACTIVE, 0);
      expect_true(stale_run_ended, "run_active left high after the handoff: RESULT leaves running");
      expect_true(
          guard_log.result == RESULT_BIST_FAULT && guard_log.cause == (CAUSE_W'(1) << CAUSE_COUNT)
                  && safe_err_p && !safe_err_n,
          $sformatf(
          "run_active left high after the handoff: result %0d cause 0x%08h",
          guard_log.result,
          guard_log.cause
          ));
      expect_true(!force_seen, "run_active left high after the handoff: no forced state");
      clear_log();

      run_fault("Q-channel timeout at wake-up", plan, FAULT_WAKE_TIMEOUT, 0, RESULT_BIST_FAULT,
                CAUSE_W'(1) << CAUSE_TIMEOUT_QCH, 1'b1);
      plan.mismatch[1] = 4'b0001;
      expected         = classify(plan);
      run_plan(plan, FAULT_ABORT_IN_EXIT, STUCK_NONE, 0);
      check_log("abort during the exit", expected, '1);
      expect_true(!exit_seen, "abort during the exit: no exit_run");
      clear_log();
      plan.mismatch[1] = 4'b0000;

      // An abort after the flush is taken when a retry of the last interval reopens the run
      plan.retry_limit = 1;
      plan.mismatch[3] = 4'b0001;
      run_plan(plan, FAULT_ABORT_IN_EXIT, STUCK_NONE, 0);
      expect_true(
          guard_log.result == RESULT_ABORTED && guard_log.cause[CAUSE_ABORT]
                  && retry_strobes == 1 && exit_seen,
          $sformatf("abort before a last-interval retry: result %0d", guard_log.result));
      clear_log();
      plan           = clean_plan(4, 2, 3);

      // Unload tag interval stuck, records and signatures consistent
      plan           = clean_plan(16, 1, 2);
      plan.tag_stuck = 1'b1;
      run_fault("stuck tag interval", plan, FAULT_NONE, 0, RESULT_BIST_FAULT,
                CAUSE_W'(1) << CAUSE_COUNT, 1'b1);
      plan = clean_plan(4, 2, 3);
    end

    // Faults outside a run
    if (TestCase inside {"", "idle"}) begin
      for (int unsigned state_input = 0; state_input < 4; state_input++) begin
        step();
        case (state_input)
          0:       seq_state = seq_state_e'(9'b0_0001_0001);
          1:       occ_state = occ_state_e'(6'b00_0000);
          2:       isol_state = isol_state_e'(14'b00_0000_0110_0000);
          default: store_state = store_state_e'(6'b11_0000);
        endcase
        idle_fault_case($sformatf("one-hot %0d", state_input), CAUSE_ONEHOT);
      end
      idle_fault_case("PRPG parity", CAUSE_PRPG_PARITY);
      idle_fault_case("MISR parity", CAUSE_MISR_PARITY);
      idle_fault_case("phase error outside a run", CAUSE_CLKB_PHASE);
      idle_fault_case("OTP uncorrectable", CAUSE_OTP_UNCORRECTABLE);
      idle_fault_case("OTP bad header", CAUSE_OTP_HEADER);
      idle_fault_case("record index from the store", CAUSE_RECORD_INDEX);
      idle_fault_case("configuration copy outside a run", CAUSE_CONFIG_PAIR);
    end

    // Watchdogs
    if (TestCase inside {"", "watchdogs"}) begin
      watchdog_case("Q-channel watchdog", WAIT_QCH, 37, CAUSE_TIMEOUT_QCH);
      watchdog_case("OTP watchdog", WAIT_OTP, 23, CAUSE_TIMEOUT_OTP);
      watchdog_case("reset acknowledge watchdog", WAIT_ACK, 51, CAUSE_TIMEOUT_ACK);
      watchdog_case("progress watchdog", WAIT_PROGRESS, 45, CAUSE_TIMEOUT_PROGRESS);
      progress_split_case(45, 20, 1'b0);
      progress_split_case(45, 20, 1'b1);
      progress_split_case(60, 1, 1'b1);
      progress_slow_otp_case();
      progress_mfg_slots_case();
    end

    // Forced nodes on the compare trees and class paths
    if (TestCase inside {"", "forced"}) begin
      forced_node_case("tree A stuck equal", FORCE_TREE_A_EQUAL, 1'b1);
      forced_node_case("tree A stuck unequal", FORCE_TREE_A_UNEQUAL, 1'b0);
      forced_node_case("tree B stuck match", FORCE_TREE_B_MATCH, 1'b1);
      forced_node_case("tree B stuck mismatch", FORCE_TREE_B_MISMATCH, 1'b0);
      forced_node_case("path A stuck pass", FORCE_PATH_A_PASS, 1'b1);
      forced_node_case("path B stuck pass", FORCE_PATH_B_PASS, 1'b1);

      // Backstop
      backstop_case("backstop, isol stuck", STUCK_ISOL, FAULT_ABORT_WINDOWS);
      backstop_case("backstop, seq stuck", STUCK_SEQ, FAULT_PHASE);
      backstop_case("backstop, seq ends the run without the exit", STUCK_SEQ_IDLE, FAULT_PHASE);
      clamped_without_run_case();
    end

    // Reset in mid-run, then a start in the first cycle after it
    if (TestCase inside {"", "reset"}) begin
      plan = clean_plan(4, 2, 3);
      set_config(4, 2, 3, 0, 1'b0);
      start_run();
      quiesce(4);
      run_window(plan, 0, 1'b0, 3, 1'b1);
      cmd.abort = 1'b1;
      steps(3);
      expect_true(guard_seq.exit_run && safe_err_p, "abort before the mid-run reset");
      @(negedge clk);
      rst_n = 1'b0;
      #1;
      expect_true(
          !guard_seq.exit_run && !safe_err_p && safe_err_n && !guard_force.force_safe
                  && guard_log.result == RESULT_NONE && guard_log.cause == '0,
          "outputs and log at their reset values while rst_n is low");
      drive_idle();
      set_config(4, 2, 3, 0, 1'b0);
      steps(3);
      rst_n = 1'b1;
      clear_monitor();
      cmd.start = 1'b1;
      step();
      seq_events.run_active = 1'b1;
      quiesce(4);
      // Windows driven one by one, because this start was issued by hand
      flush_enable      = 1'b1;
      abort_after_flush = 1'b0;
      for (int unsigned window = 0; window <= 8; window++) begin
        run_window(plan, window, window != 0, 3, window < 8);
      end
      exit_sequence(STUCK_NONE);
      expect_true(guard_log.result == RESULT_PASS && !safe_err_p && safe_err_n, $sformatf(
                  "start right after reset: result %0d", guard_log.result));
      clear_log();
    end

    if (TestCase inside {"", "manufacturing"}) begin
      manufacturing_case("manufacturing run", 2, 3, 4, MFG_CLEAN);
      manufacturing_case("manufacturing run 4 x 1", 4, 1, 2, MFG_CLEAN);
      manufacturing_case("manufacturing run, window too many", 2, 3, 4, MFG_EXTRA_WINDOW);
      manufacturing_case("manufacturing run, window too few", 3, 2, 3, MFG_MISSING_WINDOW);
      manufacturing_case("manufacturing run, short flush", 2, 2, 3, MFG_SHORT_FLUSH);
    end

    // Test points: commits in both modes, a port that differs from the
    // commit, a word outside the windows, and the clears at the exit and in
    // the safe state
    if (TestCase inside {"", "test_points"}) begin
      tp_enable = 1'b1;
      run_and_check("test-point words in a clean run", clean_plan(4, 2, 3));
      plan             = clean_plan(4, 2, 3);
      plan.retry_limit = 2;
      plan.diag_enable = 1'b1;
      plan.mismatch[1] = 4'b0011;
      plan.mismatch[2] = 4'b0111;
      run_and_check("test-point words with retries and a re-run", plan);
      plan = clean_plan(4, 2, 3);
      run_fault("test-point port bit flipped in a window", plan, FAULT_TP_FLIP, 3,
                RESULT_BIST_FAULT, CAUSE_W'(1) << CAUSE_TEST_POINT, 1'b1);
      run_fault("test-point word differs from the record at its commit", plan,
                FAULT_TP_WRONG_COMMIT, 4, RESULT_BIST_FAULT, CAUSE_W'(1) << CAUSE_TEST_POINT, 1'b1);
      manufacturing_case("manufacturing run with TP_ENABLE", 2, 3, 4, MFG_CLEAN);
      manufacturing_case("manufacturing run, port differs from TP_ENABLE", 2, 3, 4,
                         MFG_TP_MISMATCH);

      // A cleared copy turns the last run's word, shown before the next commit,
      // into a mismatch
      tp_words_given = 1'b1;
      for (int i = 0; i < NUM_INTERVALS_MAX; i++)
      tp_words[i] = TP_GROUPS'($urandom) | TP_GROUPS'(1);
      run_and_check("test-point words before a stale word", clean_plan(2, 2, 3));
      run_fault("last run's test-point word before the commit", clean_plan(2, 2, 3), FAULT_TP_STALE,
                0, RESULT_BIST_FAULT, CAUSE_W'(1) << CAUSE_TEST_POINT, 1'b1);

      // A word left on the port when the sequencer takes its exit
      tp_left_at_exit = 1'b1;
      clear_monitor();
      run_plan(clean_plan(2, 2, 3), FAULT_NONE, STUCK_NONE, 0);
      tp_left_at_exit = 1'b0;
      expect_true(
          guard_log.result == RESULT_BIST_FAULT
                  && guard_log.cause == (CAUSE_W'(1) << CAUSE_TEST_POINT) && guard_log.error,
          $sformatf(
          "test-point word left at the exit: result %0d cause 0x%08h",
          guard_log.result,
          guard_log.cause
          ));
      // The word is dropped only after the exit's first step
      clear_held_test_point();

      // The same word while uvl_isol has already left its active state
      tp_isol_first = 1'b1;
      clear_monitor();
      run_plan(clean_plan(2, 2, 3), FAULT_NONE, STUCK_NONE, 0);
      tp_isol_first = 1'b0;
      expect_true(
          guard_log.result == RESULT_BIST_FAULT
                  && guard_log.cause == (CAUSE_W'(1) << CAUSE_TEST_POINT) && guard_log.error,
          $sformatf(
          "test-point word after the isolation exit: result %0d cause 0x%08h",
          guard_log.result,
          guard_log.cause
          ));
      clear_log();

      // The word dropped at that edge instead, which is not the exit's first
      // step of the sequencer, so only the change check sees it
      tp_isol_first     = 1'b1;
      tp_drop_with_isol = 1'b1;
      clear_monitor();
      run_plan(clean_plan(2, 2, 3), FAULT_NONE, STUCK_NONE, 0);
      tp_isol_first     = 1'b0;
      tp_drop_with_isol = 1'b0;
      expect_true(
          guard_log.result == RESULT_BIST_FAULT
                  && guard_log.cause == (CAUSE_W'(1) << CAUSE_TEST_POINT) && guard_log.error,
          $sformatf(
          "test-point word dropped with the isolation exit: result %0d cause 0x%08h",
          guard_log.result,
          guard_log.cause
          ));
      clear_held_test_point();
      tp_words_given = 1'b0;

      idle_fault_case("test-point word outside a run", CAUSE_TEST_POINT);
      tp_safe_case("test-point word dropped in the safe state", 1'b1);
      tp_safe_case("test-point word kept in the safe state", 1'b0);

      // tp_mode against the clock controller's state: stuck low in TEST in a
      // run, low for one capture cycle, and high while the clocks are
      // functional outside a run, held or for one cycle
      plan = clean_plan(4, 2, 3);
      run_fault("tp_mode stuck at 0 in TEST", plan, FAULT_TP_MODE_LOW, 3, RESULT_BIST_FAULT,
                CAUSE_W'(1) << CAUSE_TEST_POINT, 1'b1);
      run_fault("tp_mode low for one capture cycle", plan, FAULT_TP_MODE_GLITCH, 5,
                RESULT_BIST_FAULT, CAUSE_W'(1) << CAUSE_TEST_POINT, 1'b1);
      tp_mode_idle_case("tp_mode stuck at 1 outside a run", 1'b1);
      tp_mode_idle_case("tp_mode high for one cycle outside a run", 1'b0);
      tp_time_and_status_cases();
      tp_enable = 1'b0;
    end

    if (TestCase inside {"", "tp_commit_lost"}) begin
      tp_commit_lost_cases();
    end

    if (TestCase inside {"", "run_record"}) begin
      run_record_cases();
    end

    if (TestCase inside {"", "log_clear_backstop"}) begin
      backstop_clear_case("LOG_CLEAR early in the backstop count", 8);
      backstop_clear_case("LOG_CLEAR late in the backstop count", GUARD_BACKSTOP_CYCLES - 12);
    end

    if (TestCase inside {"", "backstop_lock"}) begin
      backstop_busy_low_case();
      backstop_isol_term_case();
    end

    // Single stuck nodes on the compare valid, the log gate and the stop and
    // exit flops: a run whose intervals mismatch must never end as a pass
    if (TestCase inside {"", "stuck"}) begin
      plan             = clean_plan(2, 2, 3);
      plan.mismatch[0] = 4'b0001;
      // The second copy of the compare valid splits at the first compare, and
      // rail B still counts the mismatch
      $assertoff;
      force u_guard.u_compare.compare_valid_q2 = 1'b0;
      run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
      release u_guard.u_compare.compare_valid_q2;
      $asserton;
      expect_true(
          guard_log.result == RESULT_BIST_FAULT && guard_log.cause[CAUSE_RAILS] && safe_err_p
                  && !safe_err_n,
          "compare valid stuck at 0: BIST fault with the rails cause");
      clear_log();

      $assertoff;
      force u_guard.u_log.log_compare = 1'b0;
      run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
      release u_guard.u_log.log_compare;
      $asserton;
      expect_true(
          guard_log.result == RESULT_BIST_FAULT && guard_log.cause[CAUSE_RAILS] && safe_err_p
                  && !safe_err_n,
          "log compare stuck at 0: BIST fault with the rails cause");
      clear_log();

      // A passing run with a stuck compare valid ends as a BIST fault too
      $assertoff;
      force u_guard.u_compare.compare_valid_q1 = 1'b0;
      run_plan(clean_plan(2, 2, 3), FAULT_NONE, STUCK_NONE, 0);
      release u_guard.u_compare.compare_valid_q1;
      $asserton;
      expect_true(guard_log.result == RESULT_BIST_FAULT && safe_err_p && !safe_err_n, $sformatf(
                  "first compare valid stuck at 0 in a clean run: result %0d", guard_log.result));
      clear_log();

      stuck_node_cases();

      plan = clean_plan(4, 2, 3);
      for (int i = 0; i < 4; i++) plan.mismatch[i] = 4'b1111;
      force u_guard.u_log.log_stop_q = 1'b1;
      run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
      release u_guard.u_log.log_stop_q;
      expect_true(guard_log.result != RESULT_PASS && safe_err_p, "stop stuck at 1: never a pass");
      clear_log();

      // The forced flop breaks the checker's exit-only-in-a-run rule by construction
      $assertoff;
      force u_guard.u_log.log_exit_run_q = 1'b1;
      run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
      release u_guard.u_log.log_exit_run_q;
      $asserton;
      expect_true(guard_log.result != RESULT_PASS && safe_err_p, "exit stuck at 1: never a pass");
      clear_log();

      // An abort between the retry order and the retry start of the last interval
      plan                     = clean_plan(4, 2, 3);
      plan.retry_limit         = 1;
      plan.mismatch[3]         = 4'b0001;
      abort_before_retry_start = 1'b1;
      run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
      abort_before_retry_start = 1'b0;
      expect_true(guard_log.result == RESULT_ABORTED && guard_log.cause[CAUSE_ABORT],
                  "abort before the retry start of the last interval: aborted");
      clear_log();

      // A start that the sequencer never takes leaves both units idle, so
      // RESULT leaves running at the idle bound with cause 21, and the run
      // still ends at the progress timeout
      set_config(2, 2, 4, 0, 1'b0);
      clear_monitor();
      step();
      cmd.start = 1'b1;
      step();
      idle_bound_check("sequencer never active", 0);
      steps(4 * int'(cfg.wdog_progress));
      expect_true(
          guard_log.result == RESULT_BIST_FAULT && guard_log.cause[CAUSE_TIMEOUT_PROGRESS]
                  && guard_log.cause[CAUSE_RUN_RECORD],
          $sformatf(
          "sequencer never active: result %0d cause 0x%08h", guard_log.result, guard_log.cause));
      expect_true(!force_seen, "sequencer never active: no forced safe state");
      held_run_record_clear("sequencer never active");
    end

    // Diagnostic re-runs
    if (TestCase inside {"", "rerun"}) begin
      plan             = clean_plan(4, 2, 3);
      plan.diag_enable = 1'b1;
      plan.mismatch[1] = 4'b0001;
      rerun_case("diagnostics: fail then re-run", plan);
      plan.retry_limit = 2;
      plan.mismatch[1] = 4'b0111;
      plan.mismatch[2] = 4'b0001;
      rerun_case("diagnostics: re-run after the retries, intermittent next", plan);
      plan.no_table[1] = 1'b1;
      rerun_case("diagnostics: no table, no re-run", plan);
      plan.no_table[1]  = 1'b0;
      plan.stop_on_fail = 1'b1;
      rerun_case("diagnostics: STOP_ON_FAIL stops after the re-run", plan);
      plan.no_table[1] = 1'b1;
      rerun_case("diagnostics: STOP_ON_FAIL without a table stops at once", plan);
      plan             = clean_plan(3, 2, 3);
      plan.diag_enable = 1'b1;
      plan.mismatch[2] = 4'b0001;
      rerun_case("diagnostics: last interval re-run after the flush", plan);
      plan.mismatch[0] = 4'b0001;
      plan.mismatch[1] = 4'b0001;
      rerun_case("diagnostics: every interval fails", plan);
      plan.diag_enable = 1'b0;
      rerun_case("diagnostics off: no re-run", plan);

      // Compares of the abandoned windows after the retry start, P = 1, L = 1
      abandoned_compare = 1'b1;
      plan              = clean_plan(4, 1, 1);
      plan.retry_limit  = 2;
      plan.mismatch[2]  = 4'b0001;
      run_and_check("abandoned compare after a retry start, P = 1, L = 1", plan);
      plan.mismatch[0] = 4'b0011;
      run_and_check("abandoned compares after two retries, P = 1, L = 1", plan);
      plan             = clean_plan(3, 1, 1);
      plan.diag_enable = 1'b1;
      plan.mismatch[1] = 4'b0001;
      rerun_case("abandoned compare after a re-run start, P = 1, L = 1", plan);
      abandoned_compare = 1'b0;

      // An abort in the re-run ends the run as in a normal window
      plan              = clean_plan(4, 2, 3);
      plan.diag_enable  = 1'b1;
      plan.mismatch[1]  = 4'b0001;
      abort_in_rerun    = 1'b1;
      run_plan(plan, FAULT_NONE, STUCK_NONE, 0);
      abort_in_rerun = 1'b0;
      expect_true(
          guard_log.result == RESULT_ABORTED && guard_log.cause[CAUSE_ABORT]
                  && guard_log.cause[CAUSE_MISMATCH] && exit_seen && rerun_strobes == 1,
          $sformatf(
          "abort during the re-run: result %0d cause 0x%08h", guard_log.result, guard_log.cause));
      expect_true(
          guard_log.interval_class[1] == RESULT_FAIL && guard_log.interval_class[0] == RESULT_PASS,
          "abort during the re-run: classes kept");
      clear_log();
    end

    // Error rails, every cause flop and reduction of each rail
    if (TestCase inside {"", "rails"}) begin
      for (int rail = 0; rail < 2; rail++) begin
        foreach (rail_causes[index]) begin
          if (rail_causes[index] == CAUSE_ONEHOT) seq_state = SEQ_IDLE;
          rail_case_idle(1'(rail), RAIL_CAUSE_BIT, 1'b0, rail_causes[index]);
          rail_case_idle(1'(rail), RAIL_CAUSE_BIT, 1'b1, rail_causes[index]);
        end
        rail_case_idle(1'(rail), RAIL_REDUCTION, 1'b0, CAUSE_PRPG_PARITY);
        rail_case_idle(1'(rail), RAIL_REDUCTION, 1'b1, CAUSE_PRPG_PARITY);
        rail_case_run(1'(rail), RAIL_COMPARE_FLOP);
        rail_case_run(1'(rail), RAIL_ABORT_FLOP);
      end
    end

    // Low-toggle and capture-train checks
    if (TestCase inside {"", "stimulus"}) begin
      stimulus_sweep_case();
      stimulus_fault_cases();
      train_cut_case("abort in a train", FAULT_ABORT_WINDOWS, RESULT_ABORTED, CAUSE_ABORT);
      train_cut_case("droop in a train", FAULT_DROOP, RESULT_ABORTED, CAUSE_DROOP);
      train_cut_case("BIST fault in a train", FAULT_ABORT_AND_PARITY, RESULT_BIST_FAULT,
                     CAUSE_PRPG_PARITY);
    end

    // Top-up stream checks
    if (TestCase inside {"", "topup"}) topup_clean_cases();
    if (TestCase inside {"", "topup_fold"}) topup_fold_cases();
    if (TestCase inside {"", "topup_length"}) topup_length_cases();
    if (TestCase inside {"", "topup_slots"}) topup_slot_cases();
    if (TestCase inside {"", "topup_flush"}) topup_flush_cases();
    if (TestCase inside {"", "topup_toggle"}) topup_toggle_case();
    if (TestCase inside {"", "stream_wait"}) begin
      stream_wait_case("stream wait, no read outstanding", 1'b0, 1'b0);
      stream_wait_case("stream wait behind an OTP read", 1'b1, 1'b0);
      stream_wait_case("stream wait past the pulse limit", 1'b0, 1'b1);
    end

    if (TestCase inside {"", "otp_carried"}) otp_carried_cases();
    if (TestCase inside {"", "ready_wait"}) ready_wait_cases();

    // Random plans, every other one with ring steps and hold groups
    if (TestCase inside {"", "random"}) begin
      for (int run = 0; run < RandomRuns; run++) begin
        tp_enable    = run % 2 == 1;
        toggle_model = run % 2 == 0;
        run_and_check($sformatf("random run %0d", run), random_plan());
      end
      tp_enable    = 1'b0;
      toggle_model = 1'b0;
      expect_true(held_steps > 1000 && trains_drawn > 1000, $sformatf(
                  "%0d held steps and %0d trains driven", held_steps, trains_drawn));
    end

    $display("tb_guard: %0d checks, %0d errors", check_count, error_count);
    if (error_count != 0) begin
      $display("FAIL");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
