// uvl_access unit testbench
//
// One bench drives uvl_access over APB and a second copy of its register file
// on both requester ports directly, for requests that meet in one cycle. A
// register model written from the register map predicts every answer, the
// configuration and its complement, the manufacturing registers, every command
// pulse and every FIFO pop. Small models of the sequencer and the guard log
// answer START, ABORT and LOG_CLEAR, and the log model holds the guard's run
// lock for a while after some runs. A TAP request that meets an APB request
// is served in the next cycle against the state APB left.
module tb_access;
  timeunit 1ps; timeprecision 1ps;
  import uvl_pkg::*;

  localparam int unsigned ClkHalfPeriod = 1562;
  localparam longint unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned RandomTransfers = 20_000;

  // Clock, reset, seed
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle_count = 0;
  int unsigned     seed = 1;
  int unsigned     error_count = 0;

  always #(ClkHalfPeriod) clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WatchdogCycles) begin
      $display("FAIL: cycle watchdog after %0d cycles", cycle_count);
      $fatal(1);
    end
  end

  task automatic report_error(input string message);
    error_count++;
    $display("ERROR at cycle %0d: %s", cycle_count, message);
    if (error_count > 20) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endtask

  // RESULT and class codes
  localparam logic [3:0] ResultNone = 4'h0;
  localparam logic [3:0] ResultFail = 4'h1;
  localparam logic [3:0] ResultBistFault = 4'h2;
  localparam logic [3:0] ResultAborted = 4'h4;
  localparam logic [3:0] ResultRunning = 4'h7;
  localparam logic [3:0] ResultComplete = 4'hB;
  localparam logic [3:0] ResultIntermittent = 4'hD;
  localparam logic [3:0] ResultPass = 4'hE;
  localparam logic [15:0] ResultCodesDefined = 16'h6897;

  // Register model
  localparam int unsigned OwnerNone = 0;
  localparam int unsigned OwnerApb = 1;
  localparam int unsigned OwnerTap = 2;

  typedef struct {
    logic [31:0]       mode;
    logic [31:0]       run;
    logic [31:0]       capture;
    logic [31:0]       droop;
    logic [31:0]       wdog_qch;
    logic [31:0]       wdog_otp;
    logic [31:0]       wdog_reset;
    logic [31:0]       wdog_progress;
    logic [31:0]       tp_enable;
    logic [15:0][31:0] mfg_mask;
    logic [31:0]       mfg_count;
    logic [7:0][31:0]  mfg_sel;
    logic [7:0][31:0]  mfg_lo;
    logic [7:0][31:0]  mfg_hi;
  } model_cfg_t;

  typedef struct {
    model_cfg_t  cfg;
    int unsigned owner;
    bit          lock;
    bit          cmd_start;
    bit          cmd_abort;
    bit          cmd_clear;
    bit          cmd_tap;
  } model_t;

  // Environment seen by the register file in one cycle
  typedef struct {
    bit          run_active;
    bit          isol_busy;
    logic [3:0]  interval;
    logic [7:0]  pattern;
    logic [3:0]  result;
    bit          error;
    bit          run_lock;
    bit          safe_hold;
    logic [31:0] cause;
    logic [63:0] class_bits;
    logic [31:0] retries;
    logic [63:0] signature;
    logic [15:0] corrected;
    bit          header_ok;
    logic [15:0] rerun;
    logic [15:0] no_table;
    logic [15:0] clean;
    logic [4:0]  fifo_count;
    logic [15:0] dropped;
    bit          head_valid;
    logic [3:0]  head_interval;
    logic [7:0]  head_pattern;
    logic [31:0] head_groups;
    logic [15:0] tp_applied;
    bit          stream_active;
    logic [3:0]  stream_interval;
    logic [15:0] stream_words;
  } env_t;

  function automatic model_cfg_t cfg_reset();
    model_cfg_t cfg;
    cfg.mode          = 32'h0000_0000;
    cfg.run           = 32'h00C8_FF0F;
    cfg.capture       = 32'h0000_0000;
    cfg.droop         = 32'h1000_0040;
    cfg.wdog_qch      = 32'd4096;
    cfg.wdog_otp      = 32'd1024;
    cfg.wdog_reset    = 32'd65535;
    cfg.wdog_progress = 32'd4096;
    cfg.tp_enable     = '0;
    cfg.mfg_mask      = '0;
    cfg.mfg_count     = '0;
    cfg.mfg_sel       = '0;
    cfg.mfg_lo        = '0;
    cfg.mfg_hi        = '0;
    return cfg;
  endfunction

  function automatic void model_reset(ref model_t model);
    model.cfg       = cfg_reset();
    model.owner     = OwnerNone;
    model.lock      = 1'b0;
    model.cmd_start = 1'b0;
    model.cmd_abort = 1'b0;
    model.cmd_clear = 1'b0;
    model.cmd_tap   = 1'b0;
  endfunction

  // One access; bus_ok is the APB strobe and protection condition
  function automatic void model_access(ref model_t model, input bit tap, input bit write,
                                       input logic [11:0] addr, input logic [31:0] wdata,
                                       input bit bus_ok, input env_t env, output bit error,
                                       output logic [31:0] rdata, output bit pop);
    int unsigned       self;
    bit                active;
    bit                clear_locked;
    bit                may_own;
    bit                legal;
    bit                config_reg;
    logic        [9:0] word;
    model_cfg_t        base;
    self         = tap ? OwnerTap : OwnerApb;
    active       = run_locked(model, env);
    clear_locked = run_itself(model, env);
    may_own      = (model.owner == self) || (model.owner == OwnerNone);
    word         = addr[11:2];
    error        = 1'b0;
    rdata        = '0;
    pop          = 1'b0;
    base         = (model.owner == OwnerNone) ? cfg_reset() : model.cfg;

    if (!write) begin
      case (word)
        10'h000: rdata = 32'h5556_4C42;
        10'h001: rdata = 32'h0001_0005;
        10'h002: rdata = '0;
        10'h003:
        rdata = {
          12'b0,
          2'b0,
          (env.result != 0),
          env.error,
          env.pattern,
          env.interval,
          env.isol_busy | env.safe_hold,
          active,
          2'(model.owner)
        };
        10'h004: rdata = model.cfg.mode;
        10'h005: rdata = model.cfg.run;
        10'h006: rdata = model.cfg.capture;
        10'h007: rdata = model.cfg.droop;
        10'h008: rdata = model.cfg.wdog_qch;
        10'h009: rdata = model.cfg.wdog_otp;
        10'h00A: rdata = model.cfg.wdog_reset;
        10'h00B: rdata = model.cfg.wdog_progress;
        10'h00C: rdata = model.cfg.tp_enable;
        10'h010: rdata = {27'b0, env.error, env.result};
        10'h011: rdata = env.cause;
        10'h012: rdata = env.class_bits[31:0];
        10'h013: rdata = env.class_bits[63:32];
        10'h014: rdata = env.retries;
        10'h015: rdata = env.signature[31:0];
        10'h016: rdata = env.signature[63:32];
        10'h017: rdata = {15'b0, env.header_ok, env.corrected};
        10'h018: rdata = {env.no_table, env.rerun};
        10'h019: rdata = {16'b0, env.clean};
        10'h01A: rdata = {env.dropped, 11'b0, env.fifo_count};
        10'h01B:
        rdata = env.head_valid ? {8'b0, env.head_pattern, 4'b0, env.head_interval, 8'b1} : 0;
        // Only the owner, or either side while unowned, may pop
        10'h01C: begin
          if (may_own) begin
            rdata = env.head_valid ? env.head_groups : 0;
            pop   = env.head_valid;
          end else begin
            error = 1'b1;
          end
        end
        10'h01D: rdata = {16'b0, env.tp_applied};
        10'h01E: rdata = {7'b0, env.stream_active, 4'b0, env.stream_interval, env.stream_words};
        10'h050: rdata = model.cfg.mfg_count;
        default: begin
          if (word >= 10'h040 && word <= 10'h04F) begin
            rdata = model.cfg.mfg_mask[word-10'h040];
          end else if (word >= 10'h060 && word <= 10'h07F && word[1:0] == 2'd0) begin
            rdata = model.cfg.mfg_sel[word[4:2]];
          end else if (word >= 10'h060 && word <= 10'h07F && word[1:0] == 2'd1) begin
            rdata = model.cfg.mfg_lo[word[4:2]];
          end else if (word >= 10'h060 && word <= 10'h07F && word[1:0] == 2'd2) begin
            rdata = model.cfg.mfg_hi[word[4:2]];
          end else begin
            error = 1'b1;
          end
        end
      endcase
      return;
    end

    if (!bus_ok) begin
      error = 1'b1;
      return;
    end

    config_reg = 1'b1;
    legal      = 1'b1;
    case (word)
      10'h004: base.mode = wdata & 32'h0000_0037;
      10'h005: begin
        base.run = wdata & 32'h00FF_FF0F;
        legal    = (wdata[23:16] >= 1) && (wdata[23:16] <= 200);
      end
      10'h006: begin
        base.capture = wdata & 32'h0000_00FF;
        legal        = wdata[7:5] != 3'd7;
      end
      10'h007: begin
        base.droop = wdata & 32'hFFFF_0FFF;
        legal      = wdata[31:16] != 0;
      end
      // Watchdog minimums: 16 cycles for the three answer waits, 64 for progress
      10'h008: begin
        base.wdog_qch = wdata & 32'h0000_FFFF;
        legal         = wdata[15:0] >= 16;
      end
      10'h009: begin
        base.wdog_otp = wdata & 32'h0000_FFFF;
        legal         = wdata[15:0] >= 16;
      end
      10'h00A: begin
        base.wdog_reset = wdata & 32'h0000_FFFF;
        legal           = wdata[15:0] >= 16;
      end
      10'h00B: begin
        base.wdog_progress = wdata & 32'h0000_FFFF;
        legal              = wdata[15:0] >= 64;
      end
      10'h00C: base.tp_enable = wdata & 32'h0000_FFFF;
      10'h050: begin
        base.mfg_count = wdata & 32'h0000_000F;
        legal          = wdata[3:0] <= 8;
      end
      default: begin
        if (word >= 10'h040 && word <= 10'h04F) begin
          base.mfg_mask[word-10'h040] = wdata;
        end else if (word >= 10'h060 && word <= 10'h07F && word[1:0] == 2'd0) begin
          base.mfg_sel[word[4:2]] = wdata & 32'h0000_7FFF;
        end else if (word >= 10'h060 && word <= 10'h07F && word[1:0] == 2'd1) begin
          base.mfg_lo[word[4:2]] = wdata;
        end else if (word >= 10'h060 && word <= 10'h07F && word[1:0] == 2'd2) begin
          base.mfg_hi[word[4:2]] = wdata;
        end else begin
          config_reg = 1'b0;
        end
      end
    endcase

    if (config_reg) begin
      if (may_own && !active && legal) begin
        model.cfg   = base;
        model.owner = self;
      end else begin
        error = 1'b1;
      end
      return;
    end

    if (word != 10'h002) begin
      error = 1'b1;
      return;
    end
    if ($countones(wdata) > 1) begin
      error = 1'b1;
    end else if (wdata == 32'h1) begin
      if (may_own && !active && env.result == 0) begin
        model.cfg       = (model.owner == OwnerNone) ? cfg_reset() : model.cfg;
        model.owner     = self;
        model.lock      = 1'b1;
        model.cmd_start = 1'b1;
        model.cmd_tap   = tap;
      end else begin
        error = 1'b1;
      end
    end else if (wdata == 32'h2) begin
      if (!tap || model.owner == OwnerTap) begin
        if (active) begin
          if (!model.cmd_start && !model.cmd_abort) begin
            model.cmd_tap = tap;
          end
          model.cmd_abort = 1'b1;
        end
      end else begin
        error = 1'b1;
      end
    end else if (wdata == 32'h4) begin
      if ((!tap || model.owner == self) && !active) begin
        model.owner = OwnerNone;
      end else begin
        error = 1'b1;
      end
    end else if (wdata == 32'h8) begin
      if ((!tap || may_own) && !clear_locked) begin
        model.cmd_clear = 1'b1;
      end else begin
        error = 1'b1;
      end
    end
  endfunction

  // The run itself lasts from an accepted START until RESULT has left
  // running. For every request but LOG_CLEAR the run also counts as active
  // while the guard holds its own lock or the safe state.
  function automatic bit run_itself(input model_t model, input env_t env);
    return model.lock || env.run_active || env.result == ResultRunning;
  endfunction

  function automatic bit run_locked(input model_t model, input env_t env);
    return run_itself(model, env) || env.run_lock || env.safe_hold;
  endfunction

  // Lock update at the end of a cycle
  function automatic void model_end_cycle(ref model_t model, input env_t env);
    if (!model.cmd_start && env.run_active) begin
      model.lock = 1'b0;
    end
  endfunction

  function automatic void model_clear_cmd(ref model_t model);
    model.cmd_start = 1'b0;
    model.cmd_abort = 1'b0;
    model.cmd_clear = 1'b0;
    model.cmd_tap   = 1'b0;
  endfunction

  // Sequencer and guard log models
  // A directed case can hold the log view, with no run in progress
  typedef struct {
    bit          enable;
    logic [3:0]  result;
    bit          error;
    bit          run_lock;
    bit          safe_hold;
    logic [63:0] class_bits;
  } hold_t;

  typedef struct {
    env_t        env;
    int unsigned run_left;
    int unsigned rise_delay;
    bit          starting;
    int unsigned lock_left;
    bit          safe_allowed;
    hold_t       hold;
  } world_t;

  function automatic void world_reset(ref world_t world);
    world.env.run_active = 1'b0;
    world.env.result     = ResultNone;
    world.env.error      = 1'b0;
    world.env.run_lock   = 1'b0;
    world.env.safe_hold  = 1'b0;
    world.run_left       = 0;
    world.starting       = 1'b0;
    world.lock_left      = 0;
  endfunction

  function automatic logic [3:0] random_end_result();
    logic [3:0] codes[6];
    codes = '{
        ResultPass,
        ResultIntermittent,
        ResultFail,
        ResultBistFault,
        ResultAborted,
        ResultComplete
    };
    return codes[$urandom_range(0, 5)];
  endfunction

  // Next cycle's environment from the commands seen in this cycle
  function automatic void world_step(ref world_t world, input cmd_t cmd);
    world.env.isol_busy       = 1'($urandom());
    world.env.interval        = 4'($urandom());
    world.env.pattern         = 8'($urandom());
    world.env.cause           = $urandom();
    world.env.class_bits      = {$urandom(), $urandom()};
    world.env.retries         = $urandom();
    world.env.signature       = {$urandom(), $urandom()};
    world.env.corrected       = 16'($urandom());
    world.env.header_ok       = 1'($urandom());
    world.env.rerun           = 16'($urandom());
    world.env.no_table        = 16'($urandom());
    world.env.clean           = 16'($urandom());
    world.env.fifo_count      = 5'($urandom_range(0, 16));
    world.env.dropped         = 16'($urandom());
    world.env.head_valid      = 1'($urandom());
    world.env.head_interval   = 4'($urandom());
    world.env.head_pattern    = 8'($urandom());
    world.env.head_groups     = $urandom();
    world.env.tp_applied      = 16'($urandom());
    world.env.stream_active   = 1'($urandom());
    world.env.stream_interval = 4'($urandom());
    world.env.stream_words    = 16'($urandom());
    if (world.starting) begin
      if (world.rise_delay == 0) begin
        world.starting       = 1'b0;
        world.env.run_active = 1'b1;
        world.env.result     = ResultRunning;
        world.run_left       = $urandom_range(2, 40);
      end else begin
        world.rise_delay--;
      end
    end else if (world.env.run_active) begin
      if (cmd.abort && world.run_left > 3) begin
        world.run_left = 3;
      end
      if (world.run_left == 0) begin
        world.env.run_active = 1'b0;
        world.env.result     = random_end_result();
        world.env.error      = world.env.result != ResultPass;
        // Now and then the sequencer's report drops early and the guard's
        // self-check counts before it decides, holding its own lock
        if ($urandom_range(0, 3) == 0) begin
          world.env.run_lock = 1'b1;
          world.env.result   = ResultBistFault;
          world.env.error    = 1'b1;
          world.lock_left    = $urandom_range(1, 150);
        end
      end else begin
        world.run_left--;
      end
    end else if (world.env.run_lock && !world.env.safe_hold) begin
      // The decision, rarely the safe state, which lasts until reset
      if (world.lock_left == 0) begin
        if (world.safe_allowed && $urandom_range(0, 63) == 0) begin
          world.env.safe_hold = 1'b1;
        end else begin
          world.env.run_lock = 1'b0;
        end
      end else begin
        world.lock_left--;
      end
    end
    if (cmd.start) begin
      world.starting   = 1'b1;
      world.rise_delay = $urandom_range(0, 2);
    end
    // Under its own lock the guard clears only the diagnostic part of the log
    if (cmd.log_clear && !world.env.run_lock) begin
      world.env.result = ResultNone;
      world.env.error  = 1'b0;
    end
    // A BIST fault logged outside a run now and then
    if (!world.env.run_active && !world.starting && world.env.result == 0 && $urandom_range(
            0, 999
        ) == 0) begin
      world.env.result = ResultBistFault;
      world.env.error  = 1'b1;
    end
    if (world.hold.enable) begin
      world.env.run_active = 1'b0;
      world.starting       = 1'b0;
      world.lock_left      = 0;
      world.env.result     = world.hold.result;
      world.env.error      = world.hold.error;
      world.env.run_lock   = world.hold.run_lock;
      world.env.safe_hold  = world.hold.safe_hold;
      world.env.class_bits = world.hold.class_bits;
    end
  endfunction

  function automatic status_t env_status(input env_t env);
    status_t status;
    status.run_active = env.run_active;
    status.isol_busy  = env.isol_busy;
    status.interval   = env.interval;
    status.pattern    = env.pattern;
    status.tp_applied = env.tp_applied;
    return status;
  endfunction

  function automatic log_t env_log(input env_t env);
    log_t log;
    log.result = result_e'(env.result);
    log.cause  = env.cause;
    for (int n = 0; n < 16; n++) begin
      log.interval_class[n]   = result_e'(env.class_bits[4*n+:4]);
      log.interval_retries[n] = env.retries[2*n+:2];
    end
    log.signature = env.signature;
    log.error     = env.error;
    log.run_lock  = env.run_lock;
    log.safe_hold = env.safe_hold;
    return log;
  endfunction

  // The view shows the head fields as given, so the bench gives arbitrary
  // values behind a clear head_valid too
  function automatic diag_access_t env_diag(input env_t env);
    diag_access_t diag;
    diag.head_valid    = env.head_valid;
    diag.head.interval = env.head_interval;
    diag.head.pattern  = env.head_pattern;
    diag.head.groups   = env.head_groups;
    diag.count         = env.fifo_count;
    diag.dropped       = env.dropped;
    diag.rerun         = env.rerun;
    diag.no_table      = env.no_table;
    diag.clean         = env.clean;
    return diag;
  endfunction

  function automatic stream_status_t env_stream(input env_t env);
    stream_status_t stream;
    stream.active   = env.stream_active;
    stream.interval = env.stream_interval;
    stream.words    = env.stream_words;
    return stream;
  endfunction

  function automatic store_guard_t env_store(input env_t env);
    store_guard_t store;
    store                 = '0;
    store.corrected_count = env.corrected;
    store.header_ok       = env.header_ok;
    store.corrected       = 1'($urandom());
    return store;
  endfunction

  // Checks of the configuration outputs against the model
  task automatic check_cfg(input string name, input model_cfg_t cfg, input cfg_t dut_cfg,
                           input cfg_len_t dut_inv, input access_xmask_t dut_mfg,
                           input logic [TP_GROUPS-1:0] dut_tp);
    cfg_len_t len;
    if (dut_tp !== cfg.tp_enable[15:0]) begin
      report_error($sformatf(
                   "%s: test-point word %04x, expected %04x", name, dut_tp, cfg.tp_enable[15:0]));
    end
    if (dut_mfg.mask != NUM_CHAINS'(cfg.mfg_mask) ||
        dut_mfg.override_count != cfg.mfg_count[3:0]) begin
      report_error($sformatf("%s: manufacturing mask or count differs from the model", name));
    end
    for (int e = 0; e < 8; e++) begin
      if (dut_mfg.overrides[e].pattern != cfg.mfg_sel[e][11:0] ||
          dut_mfg.overrides[e].group != cfg.mfg_sel[e][14:12] ||
          dut_mfg.overrides[e].word != {cfg.mfg_hi[e], cfg.mfg_lo[e]}) begin
        report_error($sformatf("%s: manufacturing override %0d differs from the model", name, e));
      end
    end
    len.mode          = mode_e'(cfg.mode[0]);
    len.interval_last = cfg.run[3:0];
    len.pattern_last  = cfg.run[15:8];
    len.shift_len     = cfg.run[23:16];
    if (dut_cfg.len != len || dut_cfg.diag_enable != cfg.mode[1] ||
        dut_cfg.stop_on_fail != cfg.mode[2] || dut_cfg.retry_limit != cfg.mode[5:4] ||
        dut_cfg.capture.pulses_a_m1 != cfg.capture[1:0] ||
        dut_cfg.capture.pulses_b_m1 != cfg.capture[3:2] ||
        dut_cfg.capture.b_first != cfg.capture[4] || dut_cfg.capture.stagger != cfg.capture[7:5] ||
        dut_cfg.droop_resume != cfg.droop[11:0] || dut_cfg.droop_limit != cfg.droop[31:16] ||
        dut_cfg.wdog_qch != cfg.wdog_qch[15:0] || dut_cfg.wdog_otp != cfg.wdog_otp[15:0] ||
        dut_cfg.wdog_reset != cfg.wdog_reset[15:0] ||
        dut_cfg.wdog_progress != cfg.wdog_progress[15:0]) begin
      report_error($sformatf("%s: configuration differs from the model", name));
    end
    if (dut_inv != ~len) begin
      report_error($sformatf("%s: complemented copy is not the complement", name));
    end
  endtask

  task automatic check_cmd(input string name, input model_t model, input cmd_t cmd);
    if (cmd.start != model.cmd_start || cmd.abort != model.cmd_abort ||
        cmd.log_clear != model.cmd_clear ||
        ((cmd.start || cmd.abort) && (cmd.requester != requester_e'(model.cmd_tap)))) begin
      report_error($sformatf(
                   "%s: command %b, expected start %b abort %b clear %b tap %b",
                   name,
                   cmd,
                   model.cmd_start,
                   model.cmd_abort,
                   model.cmd_clear,
                   model.cmd_tap
                   ));
    end
  endtask

  // Coverage counters
  int unsigned                     count_refused;
  int unsigned                     count_accepted_write;
  int unsigned                     count_start;
  int unsigned                     count_start_refused_log;
  int unsigned                     count_take_reset;
  int unsigned                     count_same_cycle;
  int unsigned                     count_same_start;
  int unsigned                     count_reset_meet;
  int unsigned                     count_mfg_write;
  int unsigned                     count_pop;
  int unsigned                     count_pop_refused = 0;
  int unsigned                     count_tap_waited;
  int unsigned                     count_wdog_short;
  int unsigned                     count_wdog_at_minimum;
  int unsigned                     count_tp_write;
  int unsigned                     count_tp_refused_lock;
  int unsigned                     count_tp_refused_owner;
  int unsigned                     count_tp_cleared_by_take;
  int unsigned                     count_tp_applied_read;
  int unsigned                     count_guard_config       [2];
  int unsigned                     count_guard_tp           [2];
  int unsigned                     count_guard_start        [2];
  int unsigned                     count_guard_release      [2];
  int unsigned                     count_guard_clear        [2];
  int unsigned                     count_guard_status;
  int unsigned                     count_safe_refused;
  logic           [          15:0] result_codes_read = '0;
  logic           [          15:0] class_codes_read = '0;

  //--------------------------------------------------------------------------
  // APB bench
  //--------------------------------------------------------------------------
  logic           [APB_ADDR_W-1:0] apb_paddr;
  logic                            apb_psel;
  logic                            apb_penable;
  logic                            apb_pwrite;
  logic           [APB_DATA_W-1:0] apb_pwdata;
  logic           [           3:0] apb_pstrb;
  logic           [           2:0] apb_pprot;
  logic           [APB_DATA_W-1:0] apb_prdata;
  logic                            apb_pready;
  logic                            apb_pslverr;
  logic                            tap_tdo;
  logic                            tap_tdo_en;
  status_t                         a_status;
  log_t                            a_log;
  store_guard_t                    a_store;
  cfg_t                            a_cfg;
  cfg_len_t                        a_cfg_inv;
  cmd_t                            a_cmd;
  logic           [ TP_GROUPS-1:0] a_tp;
  diag_access_t                    a_diag;
  stream_status_t                  a_stream;
  access_xmask_t                   a_mfg;
  access_diag_t                    a_pop;

  uvl_access u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tck                 (1'b0),
      .trst_n              (1'b0),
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
      .tap_tms             (1'b0),
      .tap_tdi             (1'b0),
      .tap_tdo             (tap_tdo),
      .tap_tdo_en          (tap_tdo_en),
      .seq_access_status   (a_status),
      .guard_access_log    (a_log),
      .store_access_status (a_store),
      .diag_access_status  (a_diag),
      .store_access_stream (a_stream),
      .access_unit_cfg     (a_cfg),
      .access_guard_cfg_inv(a_cfg_inv),
      .access_unit_cmd     (a_cmd),
      .access_unit_tp      (a_tp),
      .access_xmask_mfg    (a_mfg),
      .access_diag_pop     (a_pop)
  );

  bind uvl_access_regs uvl_cover_access u_cover_access (.*);
  bind uvl_handshake uvl_cover_handshake u_cover_handshake (.*);
  bind uvl_access uvl_access_check u_access_check (.*);

  // APB transfers queued by the test sequence
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
    logic [2:0]  prot;
    int unsigned gap;
  } transfer_t;

  transfer_t   apb_queue           [$];
  model_t      apb_model;
  world_t      apb_world;
  bit          apb_reset_req;
  int unsigned apb_reset_cycles;
  bit          apb_reset_in_access;

  // Per-cycle bench state
  typedef enum {
    PHASE_IDLE,
    PHASE_SETUP,
    PHASE_ACCESS
  } phase_e;

  phase_e      phase;
  transfer_t   current;
  int unsigned gap_left;
  bit          in_reset;
  int unsigned reset_left;

  // Expected outputs of a cycle and the model state behind them
  typedef struct {
    bit          check;
    bit          ready;
    bit          error;
    logic [31:0] rdata;
    bit          read;
    bit          pop;
    transfer_t   transfer;
    model_t      model;
  } expect_t;

  expect_t exp_next;
  expect_t exp_now;

  task automatic apb_drive_env();
    a_status <= env_status(apb_world.env);
    a_log    <= env_log(apb_world.env);
    a_store  <= env_store(apb_world.env);
    a_diag   <= env_diag(apb_world.env);
    a_stream <= env_stream(apb_world.env);
  endtask

  always @(posedge clk) begin
    bit            serve;
    bit            error;
    logic   [31:0] rdata;
    bit            reset_now;
    bit            ready_now;
    bit            pop;
    model_t        model_before;

    // FIFO pop in the cycle that just ended, which served the predicted access
    if (exp_next.check && !in_reset && a_pop.pop !== exp_next.pop) begin
      report_error($sformatf("apb: pop %b, expected %b", a_pop.pop, exp_next.pop));
    end

    // Outputs of the cycle that just ended
    if (exp_now.check) begin
      if (apb_pready !== exp_now.ready) begin
        report_error($sformatf("apb: pready %b, expected %b", apb_pready, exp_now.ready));
      end
      if (exp_now.ready && apb_pslverr !== exp_now.error) begin
        report_error($sformatf(
                     "apb: pslverr %b, expected %b (addr 0x%03x write %b data 0x%08x)",
                     apb_pslverr,
                     exp_now.error,
                     exp_now.transfer.addr,
                     exp_now.transfer.write,
                     exp_now.transfer.wdata
                     ));
      end
      if (exp_now.ready && exp_now.read && !exp_now.error && apb_prdata !== exp_now.rdata) begin
        report_error($sformatf(
                     "apb: read 0x%03x gave 0x%08x, expected 0x%08x",
                     exp_now.transfer.addr,
                     apb_prdata,
                     exp_now.rdata
                     ));
      end
      check_cfg("apb", exp_now.model.cfg, a_cfg, a_cfg_inv, a_mfg, a_tp);
      check_cmd("apb", exp_now.model, a_cmd);
    end
    if (in_reset && cycle_count > 2 && (apb_pready !== 1'b0 || a_cmd !== '0)) begin
      report_error("apb: pready or a command during reset");
    end
    ready_now = exp_next.ready;
    exp_now   = exp_next;

    // Protocol: leave the access phase when pready was seen
    if (phase == PHASE_ACCESS && apb_pready && !in_reset) begin
      phase = PHASE_IDLE;
    end else if (phase == PHASE_SETUP) begin
      phase = PHASE_ACCESS;
    end

    // Environment follows the commands of the cycle that just ended
    if (!in_reset) begin
      world_step(apb_world, a_cmd);
    end

    // Reset requests from the sequence
    reset_now = 1'b0;
    if (apb_reset_req && (!apb_reset_in_access || phase == PHASE_ACCESS)) begin
      apb_reset_req = 1'b0;
      reset_now     = 1'b1;
      in_reset      = 1'b1;
      reset_left    = apb_reset_cycles;
      if (phase == PHASE_ACCESS) begin
        count_reset_meet++;
      end
    end else if (in_reset) begin
      if (reset_left == 0) begin
        in_reset = 1'b0;
      end else begin
        reset_left--;
      end
    end
    if (reset_now) begin
      exp_now.check = 1'b0;
    end

    // Start the next transfer
    if (phase == PHASE_IDLE && !in_reset) begin
      if (gap_left != 0) begin
        gap_left--;
      end else if (apb_queue.size() != 0) begin
        current  = apb_queue.pop_front();
        gap_left = current.gap;
        phase    = PHASE_SETUP;
      end
    end

    apb_psel    <= phase != PHASE_IDLE;
    apb_penable <= phase == PHASE_ACCESS;
    apb_pwrite  <= current.write;
    apb_paddr   <= current.addr;
    apb_pwdata  <= current.wdata;
    apb_pstrb   <= current.strb;
    apb_pprot   <= current.prot;
    rst_n       <= !in_reset;
    apb_drive_env();

    // Predict the outputs of the next cycle
    model_clear_cmd(apb_model);
    exp_next.check    = 1'b1;
    exp_next.ready    = 1'b0;
    exp_next.error    = 1'b0;
    exp_next.read     = 1'b0;
    exp_next.pop      = 1'b0;
    exp_next.transfer = current;
    if (in_reset) begin
      model_reset(apb_model);
      world_reset(apb_world);
    end else begin
      serve = (phase == PHASE_SETUP) || (phase == PHASE_ACCESS && !ready_now);
      if (serve) begin
        model_before = apb_model;
        model_access(apb_model, 1'b0, current.write, current.addr, current.wdata,
                     (current.strb == 4'hF) && current.prot[0], apb_world.env, error, rdata, pop);
        tally_new(model_before, apb_model, 1'b0, current.write, current.addr, current.wdata,
                  (current.strb == 4'hF) && current.prot[0], error, apb_world.env);
        exp_next.pop   = pop;
        exp_next.ready = 1'b1;
        exp_next.error = error;
        exp_next.rdata = rdata;
        exp_next.read  = !current.write;
        tally(current.write, current.addr, current.wdata, error, apb_world.env);
      end
      model_end_cycle(apb_model, apb_world.env);
    end
    exp_next.model = apb_model;
  end

  function automatic void tally(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                                input bit error, input env_t env);
    if (error) begin
      count_refused++;
      if (write && addr[11:2] == 10'h002 && wdata == 32'h1 && env.result != 0) begin
        count_start_refused_log++;
      end
    end else if (write && addr[11:2] >= 10'h004 && addr[11:2] <= 10'h00B) begin
      count_accepted_write++;
    end else if (write && addr[11:2] >= 10'h040) begin
      count_mfg_write++;
    end else if (!write && addr[11:2] == 10'h01C && env.head_valid) begin
      count_pop++;
    end else if (write && addr[11:2] == 10'h002 && wdata == 32'h1) begin
      count_start++;
    end
  endfunction

  // Configuration words and their legal values, for the tallies
  function automatic bit is_config_word(input logic [9:0] word);
    return (word >= 10'h004 && word <= 10'h00C) || (word >= 10'h040 && word <= 10'h050) ||
        (word >= 10'h060 && word <= 10'h07F && word[1:0] != 2'd3);
  endfunction

  function automatic bit config_legal(input logic [9:0] word, input logic [31:0] wdata);
    case (word)
      10'h005:                   return (wdata[23:16] >= 1) && (wdata[23:16] <= 200);
      10'h006:                   return wdata[7:5] != 3'd7;
      10'h007:                   return wdata[31:16] != 0;
      10'h008, 10'h009, 10'h00A: return wdata[15:0] >= 16;
      10'h00B:                   return wdata[15:0] >= 64;
      10'h050:                   return wdata[3:0] <= 8;
      default:                   return 1'b1;
    endcase
  endfunction

  // Watchdog minimums, TP_ENABLE, the guard's lock and the codes read,
  // classified on the model state before the access
  function automatic void tally_new(input model_t model_before, input model_t model_after,
                                    input bit tap, input bit write, input logic [11:0] addr,
                                    input logic [31:0] wdata, input bit bus_ok, input bit error,
                                    input env_t env);
    int unsigned self;
    bit          active;
    bit          may_own;
    bit          guard_alone;
    bit          config_ok;
    int unsigned minimum;
    self        = tap ? OwnerTap : OwnerApb;
    active      = run_locked(model_before, env);
    may_own     = (model_before.owner == self) || (model_before.owner == OwnerNone);
    config_ok   = is_config_word(addr[11:2]) && may_own && config_legal(addr[11:2], wdata);
    // The guard's lock with the sequencer's report low and RESULT not running
    guard_alone = env.run_lock && !run_itself(model_before, env);
    if (!write && addr[11:2] == 10'h01D) begin
      count_tp_applied_read++;
    end
    if (!write && !error && addr[11:2] == 10'h003 && env.run_lock) begin
      count_guard_status++;
    end
    if (!write && !error && addr[11:2] == 10'h010) begin
      result_codes_read[env.result] = 1'b1;
    end
    if (!write && !error && (addr[11:2] == 10'h012 || addr[11:2] == 10'h013)) begin
      for (int n = 0; n < 8; n++) begin
        class_codes_read[env.class_bits[32*addr[2]+4*n+:4]] = 1'b1;
      end
    end
    if (!write || !bus_ok) begin
      return;
    end
    if (guard_alone && error) begin
      if (addr[11:2] == 10'h00C && may_own) begin
        count_guard_tp[tap]++;
      end else if (config_ok) begin
        count_guard_config[tap]++;
      end else if (addr[11:2] == 10'h002 && wdata == 32'h1 && may_own && env.result == 0) begin
        count_guard_start[tap]++;
      end else if (addr[11:2] == 10'h002 && wdata == 32'h4 &&
                   (!tap || model_before.owner == self)) begin
        count_guard_release[tap]++;
      end
    end
    if (guard_alone && !error && addr[11:2] == 10'h002 && wdata == 32'h8) begin
      count_guard_clear[tap]++;
    end
    if (env.safe_hold && error && config_ok) begin
      count_safe_refused++;
    end
    if (addr[11:2] == 10'h00C) begin
      if (!error) begin
        count_tp_write++;
      end else if (may_own && active) begin
        count_tp_refused_lock++;
      end else if (!may_own && !active) begin
        count_tp_refused_owner++;
      end
    end
    if (addr[11:2] >= 10'h008 && addr[11:2] <= 10'h00B && may_own && !active) begin
      minimum = (addr[11:2] == 10'h00B) ? 64 : 16;
      if (wdata[15:0] < minimum) begin
        count_wdog_short++;
      end else if (wdata[15:0] == minimum) begin
        count_wdog_at_minimum++;
      end
    end
    if (!error && model_before.owner == OwnerNone && model_before.cfg.tp_enable != 0 &&
        model_after.cfg.tp_enable == 0) begin
      count_tp_cleared_by_take++;
    end
  endfunction

  //--------------------------------------------------------------------------
  // Two-requester bench on the register file alone
  //--------------------------------------------------------------------------
  logic                            r_apb_valid;
  logic                            r_apb_write;
  logic           [APB_ADDR_W-1:0] r_apb_addr;
  logic           [APB_DATA_W-1:0] r_apb_wdata;
  logic                            r_apb_error;
  logic           [APB_DATA_W-1:0] r_apb_rdata;
  logic                            r_tap_valid;
  logic                            r_tap_write;
  logic           [APB_ADDR_W-1:0] r_tap_addr;
  logic           [APB_DATA_W-1:0] r_tap_wdata;
  logic                            r_tap_rsp_valid;
  logic                            r_tap_error;
  logic           [APB_DATA_W-1:0] r_tap_rdata;
  status_t                         r_status;
  log_t                            r_log;
  store_guard_t                    r_store;
  diag_access_t                    r_diag;
  stream_status_t                  r_stream;
  cfg_t                            r_cfg;
  cfg_len_t                        r_cfg_inv;
  cmd_t                            r_cmd;
  logic           [ TP_GROUPS-1:0] r_tp;
  access_xmask_t                   r_mfg;
  access_diag_t                    r_pop;
  logic                            r_rst_n = 1'b0;

  uvl_access_regs u_regs_dual (
      .clk                 (clk),
      .rst_n               (r_rst_n),
      .apb_req_valid       (r_apb_valid),
      .apb_req_write       (r_apb_write),
      .apb_req_addr        (r_apb_addr),
      .apb_req_wdata       (r_apb_wdata),
      .apb_rsp_error       (r_apb_error),
      .apb_rsp_rdata       (r_apb_rdata),
      .tap_req_valid       (r_tap_valid),
      .tap_req_write       (r_tap_write),
      .tap_req_addr        (r_tap_addr),
      .tap_req_wdata       (r_tap_wdata),
      .tap_rsp_valid       (r_tap_rsp_valid),
      .tap_rsp_error       (r_tap_error),
      .tap_rsp_rdata       (r_tap_rdata),
      .seq_access_status   (r_status),
      .guard_access_log    (r_log),
      .store_access_status (r_store),
      .diag_access_status  (r_diag),
      .store_access_stream (r_stream),
      .access_unit_cfg     (r_cfg),
      .access_guard_cfg_inv(r_cfg_inv),
      .access_unit_cmd     (r_cmd),
      .access_unit_tp      (r_tp),
      .access_xmask_mfg    (r_mfg),
      .access_diag_pop     (r_pop)
  );

  typedef struct {
    bit        apb_valid;
    transfer_t apb;
    bit        tap_valid;
    transfer_t tap;
  } dual_t;

  dual_t            dual_queue           [$];
  model_t           dual_model;
  world_t           dual_world;
  bit               dual_running;
  dual_t            dual_now;
  bit               dual_exp_apb_error;
  logic      [31:0] dual_exp_apb_rdata;
  bit               dual_exp_tap_valid;
  bit               dual_exp_tap_error;
  logic      [31:0] dual_exp_tap_rdata;
  bit               dual_exp_pop;
  bit               dual_check_rsp;
  model_t           dual_exp_model;
  model_t           dual_exp_model_now;
  bit               dual_check_state;
  bit               dual_check_state_now;
  bit               dual_tap_waiting;
  transfer_t        dual_tap_held;

  always @(posedge clk) begin
    bit            error;
    logic   [31:0] rdata;
    bit            pop;
    bit            tap_present;
    model_t        model_before;

    // Answers of the cycle that just ended, and the state it left
    if (dual_check_rsp) begin
      if (dual_now.apb_valid && (r_apb_error !== dual_exp_apb_error ||
          (!dual_now.apb.write && !dual_exp_apb_error && r_apb_rdata !== dual_exp_apb_rdata))) begin
        report_error($sformatf(
                     "dual apb: error %b data 0x%08x, expected %b 0x%08x (addr 0x%03x)",
                     r_apb_error,
                     r_apb_rdata,
                     dual_exp_apb_error,
                     dual_exp_apb_rdata,
                     dual_now.apb.addr
                     ));
      end
      if (r_tap_rsp_valid !== dual_exp_tap_valid) begin
        report_error($sformatf(
                     "dual tap: answer %b, expected %b", r_tap_rsp_valid, dual_exp_tap_valid));
      end
      if (dual_exp_tap_valid && (r_tap_error !== dual_exp_tap_error ||
          (!dual_tap_held.write && !dual_exp_tap_error && r_tap_rdata !== dual_exp_tap_rdata))) begin
        report_error($sformatf(
                     "dual tap: error %b data 0x%08x, expected %b 0x%08x (addr 0x%03x)",
                     r_tap_error,
                     r_tap_rdata,
                     dual_exp_tap_error,
                     dual_exp_tap_rdata,
                     dual_tap_held.addr
                     ));
      end
      if (r_pop.pop !== dual_exp_pop) begin
        report_error($sformatf("dual: pop %b, expected %b", r_pop.pop, dual_exp_pop));
      end
    end
    if (dual_check_state_now) begin
      check_cfg("dual", dual_exp_model_now.cfg, r_cfg, r_cfg_inv, r_mfg, r_tp);
      check_cmd("dual", dual_exp_model_now, r_cmd);
    end
    dual_exp_model_now   = dual_exp_model;
    dual_check_state_now = dual_check_state;

    if (dual_running) begin
      world_step(dual_world, r_cmd);
    end

    // Next requests. The handshake offers no new TAP request while one waits,
    // so a new one is held back a cycle.
    dual_now = '{default: '0};
    if (dual_running && dual_queue.size() != 0) begin
      dual_now = dual_queue.pop_front();
    end
    if (dual_tap_waiting && dual_now.tap_valid) begin
      dual_queue.push_front(dual_pair(1'b0, dual_now.tap, 1'b1, dual_now.tap));
      dual_now.tap_valid = 1'b0;
    end
    if (dual_now.tap_valid) begin
      dual_tap_held = dual_now.tap;
    end
    tap_present = dual_now.tap_valid || dual_tap_waiting;
    r_apb_valid <= dual_now.apb_valid;
    r_apb_write <= dual_now.apb.write;
    r_apb_addr  <= dual_now.apb.addr;
    r_apb_wdata <= dual_now.apb.wdata;
    r_tap_valid <= dual_now.tap_valid;
    r_tap_write <= dual_tap_held.write;
    r_tap_addr  <= dual_tap_held.addr;
    r_tap_wdata <= dual_tap_held.wdata;
    r_status    <= env_status(dual_world.env);
    r_log       <= env_log(dual_world.env);
    r_store     <= env_store(dual_world.env);
    r_diag      <= env_diag(dual_world.env);
    r_stream    <= env_stream(dual_world.env);

    model_clear_cmd(dual_model);
    dual_check_rsp     = dual_running;
    dual_check_state   = dual_running;
    dual_exp_tap_valid = 1'b0;
    dual_exp_pop       = 1'b0;
    if (dual_running) begin
      if (dual_now.apb_valid) begin
        model_before = dual_model;
        model_access(dual_model, 1'b0, dual_now.apb.write, dual_now.apb.addr, dual_now.apb.wdata,
                     1'b1, dual_world.env, error, rdata, pop);
        tally_new(model_before, dual_model, 1'b0, dual_now.apb.write, dual_now.apb.addr,
                  dual_now.apb.wdata, 1'b1, error, dual_world.env);
        dual_exp_apb_error = error;
        dual_exp_apb_rdata = rdata;
        dual_exp_pop       = pop;
        if (!dual_now.apb.write && dual_now.apb.addr[11:2] == 10'h01C && error) begin
          count_pop_refused++;
        end
        if (tap_present) begin
          count_same_cycle++;
          if (dual_now.apb.write && dual_tap_held.write && dual_now.apb.addr[11:2] == 10'h002 &&
              dual_tap_held.addr[11:2] == 10'h002 && dual_now.apb.wdata == 1 &&
              dual_tap_held.wdata == 1 && !error) begin
            count_same_start++;
          end
        end
        if (tap_present && dual_tap_waiting) begin
          count_tap_waited++;
        end
        dual_tap_waiting = tap_present;
      end else if (tap_present) begin
        if (dual_tap_held.write && dual_tap_held.addr[11:2] >= 10'h004 &&
            dual_tap_held.addr[11:2] <= 10'h00B && dual_model.owner == OwnerNone) begin
          count_take_reset++;
        end
        model_before = dual_model;
        model_access(dual_model, 1'b1, dual_tap_held.write, dual_tap_held.addr, dual_tap_held.wdata,
                     1'b1, dual_world.env, error, rdata, pop);
        tally_new(model_before, dual_model, 1'b1, dual_tap_held.write, dual_tap_held.addr,
                  dual_tap_held.wdata, 1'b1, error, dual_world.env);
        dual_exp_tap_valid = 1'b1;
        dual_exp_tap_error = error;
        dual_exp_tap_rdata = rdata;
        dual_exp_pop       = pop;
        if (!dual_tap_held.write && dual_tap_held.addr[11:2] == 10'h01C && error) begin
          count_pop_refused++;
        end
        dual_tap_waiting = 1'b0;
      end
      model_end_cycle(dual_model, dual_world.env);
    end
    dual_exp_model = dual_model;
  end

  //--------------------------------------------------------------------------
  // Stimulus
  //--------------------------------------------------------------------------
  localparam logic [11:0] AddrCtrl = 12'h008;

  function automatic transfer_t make(input bit write, input logic [11:0] addr,
                                     input logic [31:0] wdata);
    transfer_t t;
    t.write = write;
    t.addr  = addr;
    t.wdata = wdata;
    t.strb  = 4'hF;
    t.prot  = 3'b001;
    t.gap   = 0;
    return t;
  endfunction

  // A random access, weighted towards the interesting cases
  function automatic transfer_t random_transfer();
    transfer_t          t;
    int unsigned        pick;
    logic        [11:0] config_addr;
    logic        [11:0] mfg_addr;
    mfg_addr = ($urandom_range(0, 1) == 1) ? 12'h100 + 12'(4 * $urandom_range(0, 16)) :
        12'h180 + 12'(4 * $urandom_range(0, 31));
    config_addr = ($urandom_range(0, 2) == 0) ? mfg_addr : 12'h010 + 12'(4 * $urandom_range(0, 8));
    pick = $urandom_range(0, 99);
    if (pick < 30) begin
      t = make(
          1'b0,
          ($urandom_range(
              0, 2
          ) == 0) ? mfg_addr : 12'(4 * $urandom_range(
              0, 30
          )) | 12'($urandom_range(
              0, 3
          )),
          32'h0
      );
    end else if (pick < 55) begin
      t = make(1'b1, config_addr, $urandom());
      if (config_addr == 12'h140 && $urandom_range(0, 3) != 0) begin
        t.wdata[3:0] = 4'($urandom_range(0, 8));
      end
      if ($urandom_range(0, 1) == 1) begin
        // Mostly legal values
        t.wdata[23:16] = 8'($urandom_range(1, 200));
        t.wdata[7:5]   = 3'($urandom_range(0, 6));
        t.wdata[31:16] = (config_addr == 12'h01C) ? 16'($urandom_range(1, 65535)) : t.wdata[31:16];
        t.wdata[15:0]  = (config_addr >= 12'h020) ? 16'($urandom_range(1, 65535)) : t.wdata[15:0];
      end
      // Watchdog values around the minimums
      if (config_addr >= 12'h020 && config_addr <= 12'h02C && $urandom_range(0, 3) == 0) begin
        t.wdata[15:0] = 16'($urandom_range(0, 80));
      end
    end else if (pick < 85) begin
      t = make(1'b1, AddrCtrl, 32'h1 << $urandom_range(0, 3));
    end else if (pick < 90) begin
      t = make(1'b1, AddrCtrl, $urandom() & 32'h0000_000F);
    end else if (pick < 95) begin
      t = make(1'b1, 12'(4 * $urandom_range(0, ($urandom_range(0, 1) == 1) ? 127 : 1023)),
               $urandom());
    end else begin
      t      = make(1'b1, config_addr, $urandom());
      t.strb = 4'($urandom());
      t.prot = 3'($urandom());
    end
    t.gap = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 4) : 0;
    return t;
  endfunction

  task automatic apb_wait_idle();
    int unsigned waited;
    waited = 0;
    while ((apb_queue.size() != 0 || phase != PHASE_IDLE) && waited < 1_000_000) begin
      @(posedge clk);
      waited++;
    end
    repeat (3) @(posedge clk);
  endtask

  task automatic apb_reset(input int unsigned cycles, input bit in_access);
    apb_reset_cycles    = cycles;
    apb_reset_in_access = in_access;
    apb_reset_req       = 1'b1;
    while (apb_reset_req) begin
      if (in_access && apb_queue.size() == 0) begin
        apb_queue.push_back(random_transfer());
      end
      @(posedge clk);
    end
  endtask

  task automatic dual_wait_idle();
    while (dual_queue.size() != 0) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  function automatic dual_t dual_pair(input bit apb_valid, input transfer_t apb,
                                      input bit tap_valid, input transfer_t tap);
    dual_t d;
    d.apb_valid = apb_valid;
    d.apb       = apb;
    d.tap_valid = tap_valid;
    d.tap       = tap;
    return d;
  endfunction

  // A log view with no run in progress
  function automatic hold_t make_hold(input logic [3:0] result, input bit error, input bit run_lock,
                                      input bit safe_hold);
    hold_t hold;
    hold.enable     = 1'b1;
    hold.result     = result;
    hold.error      = error;
    hold.run_lock   = run_lock;
    hold.safe_hold  = safe_hold;
    hold.class_bits = {$urandom(), $urandom()};
    return hold;
  endfunction

  // Every configuration register once, with legal values
  function automatic void push_config_writes(ref transfer_t queue[$], input logic [31:0] salt);
    queue.push_back(make(1'b1, 12'h010, 32'h0000_0031 ^ (salt & 32'h6)));
    queue.push_back(make(1'b1, 12'h014, 32'h0040_0305 ^ (salt & 32'h0300_0F00)));
    queue.push_back(make(1'b1, 12'h018, 32'h0000_00B5 ^ (salt & 32'h0000_001F)));
    queue.push_back(make(1'b1, 12'h01C, 32'h0200_0123 ^ (salt & 32'h00F0_0F00)));
    queue.push_back(make(1'b1, 12'h020, 32'h0000_0100 | (salt & 32'h0000_0F0F)));
    queue.push_back(make(1'b1, 12'h024, 32'h0000_0200 | (salt & 32'h0000_0F0F)));
    queue.push_back(make(1'b1, 12'h028, 32'h0000_0300 | (salt & 32'h0000_0F0F)));
    queue.push_back(make(1'b1, 12'h02C, 32'h0000_0400 | (salt & 32'h0000_0F0F)));
    queue.push_back(make(1'b1, 12'h030, 32'h0000_5A5A ^ (salt & 32'h0000_FFFF)));
    queue.push_back(make(1'b1, 12'h100 + 12'(4 * (salt % 16)), salt | 32'h1));
    queue.push_back(make(1'b1, 12'h140, 32'(1 + salt % 8)));
    queue.push_back(make(1'b1, 12'h190, 32'h0000_2345 ^ (salt & 32'h0000_0FFF)));
    queue.push_back(make(1'b1, 12'h194, ~salt));
    queue.push_back(make(1'b1, 12'h198, salt ^ 32'h8000_0001));
  endfunction

  // Reads of the configuration and of STATUS
  function automatic void push_config_reads(ref transfer_t queue[$]);
    for (int unsigned a = 4; a < 13; a++) begin
      queue.push_back(make(1'b0, 12'(4 * a), 32'h0));
    end
    queue.push_back(make(1'b0, 12'h140, 32'h0));
    queue.push_back(make(1'b0, 12'h194, 32'h0));
    queue.push_back(make(1'b0, 12'h00C, 32'h0));
  endfunction

  initial begin
    transfer_t none;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_access seed %0d", seed);

    none          = make(1'b0, 12'h000, 32'h0);
    phase         = PHASE_IDLE;
    gap_left      = 0;
    in_reset      = 1'b1;
    reset_left    = 3;
    apb_reset_req = 1'b0;
    exp_next      = '{default: '0};
    exp_now       = '{default: '0};
    current       = none;
    dual_running  = 1'b0;
    model_reset(apb_model);
    world_reset(apb_world);
    model_reset(dual_model);
    world_reset(dual_world);
    apb_world.safe_allowed  = 1'b1;
    dual_world.safe_allowed = 1'b0;
    apb_world.hold.enable   = 1'b0;
    dual_world.hold.enable  = 1'b0;

    // Reset values and access types, with a read in the first cycle after reset
    for (int unsigned a = 0; a < 1024; a++) begin
      apb_queue.push_back(make(1'b0, 12'(4 * a), 32'h0));
    end
    for (int unsigned a = 0; a < 32; a++) begin
      if (a < 4 || a > 11) begin
        apb_queue.push_back(make(1'b1, 12'(4 * a), 32'hFFFF_FFFF));
      end
    end
    apb_wait_idle();

    // Illegal values, bus conditions and CTRL with several bits
    apb_queue.push_back(make(1'b1, 12'h014, 32'h0000_FF0F));
    apb_queue.push_back(make(1'b1, 12'h014, 32'h00C9_FF0F));
    apb_queue.push_back(make(1'b1, 12'h018, 32'h0000_00E0));
    apb_queue.push_back(make(1'b1, 12'h01C, 32'h0000_0040));
    for (int unsigned a = 8; a < 12; a++) begin
      apb_queue.push_back(make(1'b1, 12'(4 * a), 32'hFFFF_0000));
    end
    begin
      transfer_t t;
      t      = make(1'b1, 12'h010, 32'h1);
      t.strb = 4'b0111;
      apb_queue.push_back(t);
      t.strb = 4'hF;
      t.prot = 3'b000;
      apb_queue.push_back(t);
    end
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h3));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h9));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h0));

    // Watchdog minimums, one below and exactly at each
    for (int unsigned a = 8; a < 12; a++) begin
      apb_queue.push_back(make(1'b1, 12'(4 * a), (a == 11) ? 32'd63 : 32'd15));
      apb_queue.push_back(make(1'b0, 12'(4 * a), 32'h0));
      apb_queue.push_back(make(1'b1, 12'(4 * a), (a == 11) ? 32'd64 : 32'd16));
      apb_queue.push_back(make(1'b0, 12'(4 * a), 32'h0));
      apb_queue.push_back(make(1'b1, 12'(4 * a), 32'h0001_0000));
    end

    // TP_ENABLE keeps only its 16 bits, TP_APPLIED shows the word on tp_en
    apb_queue.push_back(make(1'b1, 12'h030, 32'hFFFF_A5C3));
    apb_queue.push_back(make(1'b0, 12'h030, 32'h0));
    apb_queue.push_back(make(1'b0, 12'h074, 32'h0));
    apb_queue.push_back(make(1'b1, 12'h030, 32'h0000_0001));
    apb_queue.push_back(make(1'b0, 12'h030, 32'h0));
    for (int unsigned a = 0; a < 32; a++) begin
      apb_queue.push_back(make(1'b0, 12'(4 * a), 32'h0));
    end
    apb_wait_idle();

    // Ownership take with configuration reset, then a run and its lock
    apb_queue.push_back(make(1'b1, 12'h014, 32'h0010_0203));
    apb_queue.push_back(make(1'b1, 12'h018, 32'h0000_00C5));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h4));
    apb_queue.push_back(make(1'b0, 12'h014, 32'h0));
    apb_queue.push_back(make(1'b1, 12'h010, 32'h0000_0035));
    apb_queue.push_back(make(1'b0, 12'h014, 32'h0));
    apb_queue.push_back(make(1'b0, 12'h018, 32'h0));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h1));
    apb_queue.push_back(make(1'b1, 12'h014, 32'h0010_0203));
    apb_queue.push_back(make(1'b1, 12'h030, 32'h0000_8001));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h1));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h8));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h4));
    apb_queue.push_back(make(1'b0, 12'h00C, 32'h0));
    apb_wait_idle();
    repeat (60) @(posedge clk);
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h1));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h8));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h1));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h2));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h2));
    apb_wait_idle();

    // A take returns TP_ENABLE to 0 before its own write
    repeat (60) @(posedge clk);
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h8));
    apb_queue.push_back(make(1'b1, 12'h030, 32'h0000_1234));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h4));
    apb_queue.push_back(make(1'b1, 12'h010, 32'h0000_0001));
    apb_queue.push_back(make(1'b0, 12'h030, 32'h0));
    apb_queue.push_back(make(1'b1, 12'h030, 32'h0000_4321));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h4));
    apb_queue.push_back(make(1'b1, 12'h030, 32'h0000_00F0));
    apb_queue.push_back(make(1'b0, 12'h030, 32'h0));
    apb_wait_idle();

    // The guard's own lock with the sequencer idle and the log clear refuses
    // every configuration write, START and RELEASE, and still takes
    // LOG_CLEAR and ABORT. The block is owned by APB first, so that the lock
    // is the one reason for each refusal.
    apb_reset(2, 1'b0);
    apb_queue.push_back(make(1'b1, 12'h010, 32'h0000_0001));
    apb_wait_idle();
    apb_world.hold = make_hold(ResultNone, 1'b0, 1'b1, 1'b0);
    repeat (2) @(posedge clk);
    push_config_writes(apb_queue, $urandom());
    push_config_reads(apb_queue);
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h1));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h4));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h8));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h2));
    apb_queue.push_back(make(1'b0, 12'h00C, 32'h0));
    apb_wait_idle();

    // The same with a BIST fault logged, and in the safe state
    apb_world.hold = make_hold(ResultBistFault, 1'b1, 1'b1, 1'b0);
    repeat (2) @(posedge clk);
    push_config_writes(apb_queue, $urandom());
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h4));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h8));
    apb_queue.push_back(make(1'b0, 12'h040, 32'h0));
    apb_wait_idle();
    apb_world.hold = make_hold(ResultBistFault, 1'b1, 1'b1, 1'b1);
    repeat (2) @(posedge clk);
    push_config_writes(apb_queue, $urandom());
    push_config_reads(apb_queue);
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h4));
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h8));
    apb_wait_idle();

    // Once the guard lets go the same requests are accepted
    apb_world.hold = make_hold(ResultNone, 1'b0, 1'b0, 1'b0);
    repeat (2) @(posedge clk);
    push_config_writes(apb_queue, $urandom());
    push_config_reads(apb_queue);
    apb_queue.push_back(make(1'b1, AddrCtrl, 32'h4));
    apb_wait_idle();

    // RESULT, STATUS.START_BLOCKED and CLASS show every code, and START is
    // refused for any of them but 0
    for (int unsigned code = 0; code < 16; code++) begin
      apb_world.hold = make_hold(4'(code), 1'($urandom()), 1'b0, 1'b0);
      repeat (2) @(posedge clk);
      apb_queue.push_back(make(1'b0, 12'h040, 32'h0));
      apb_queue.push_back(make(1'b0, 12'h00C, 32'h0));
      apb_queue.push_back(make(1'b0, 12'h048, 32'h0));
      apb_queue.push_back(make(1'b0, 12'h04C, 32'h0));
      if (code != 0) begin
        apb_queue.push_back(make(1'b1, AddrCtrl, 32'h1));
      end
      apb_wait_idle();
    end
    apb_world.hold.enable = 1'b0;
    apb_reset(2, 1'b0);

    // Access phase that meets reset, and transfers right after reset
    for (int unsigned trial = 0; trial < 20; trial++) begin
      for (int unsigned k = 0; k < 6; k++) begin
        apb_queue.push_back(random_transfer());
      end
      repeat ($urandom_range(0, 12)) @(posedge clk);
      apb_reset($urandom_range(0, 3), 1'b1);
      apb_wait_idle();
      apb_reset($urandom_range(0, 3), 1'b0);
      apb_queue.push_back(make(1'b0, 12'h014, 32'h0));
      apb_queue.push_back(make(1'b1, 12'h014, 32'h0020_0101));
      apb_wait_idle();
    end

    // Random traffic with resets in mid-traffic
    for (int unsigned n = 0; n < RandomTransfers; n++) begin
      apb_queue.push_back(random_transfer());
      if (n % 2000 == 1999) begin
        apb_reset($urandom_range(0, 3), 1'($urandom_range(0, 1)));
      end
    end
    apb_wait_idle();

    // Same-cycle requests on the register file
    dual_running = 1'b0;
    r_rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    r_rst_n <= 1'b1;
    dual_running = 1'b1;
    dual_queue.push_back(dual_pair(
                         1'b1, make(1'b1, AddrCtrl, 32'h1), 1'b1, make(1'b1, AddrCtrl, 32'h1)));
    dual_wait_idle();
    repeat (80) @(posedge clk);
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, AddrCtrl, 32'h8), 1'b0, none));
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, AddrCtrl, 32'h4), 1'b0, none));
    dual_queue.push_back(dual_pair(1'b0, none, 1'b1, make(1'b1, 12'h014, 32'h0001_0101)));
    dual_queue.push_back(
        dual_pair(1'b1, make(1'b1, 12'h014, 32'h0002_0202), 1'b1, make(1'b0, 12'h014, 32'h0)));
    dual_queue.push_back(dual_pair(
                         1'b1, make(1'b1, AddrCtrl, 32'h1), 1'b1, make(1'b1, AddrCtrl, 32'h4)));
    dual_queue.push_back(dual_pair(
                         1'b1, make(1'b1, AddrCtrl, 32'h4), 1'b1, make(1'b1, AddrCtrl, 32'h1)));
    dual_queue.push_back(dual_pair(
                         1'b1, make(1'b0, 12'h00C, 32'h0), 1'b1, make(1'b1, AddrCtrl, 32'h2)));
    dual_wait_idle();
    repeat (80) @(posedge clk);

    // TP_ENABLE from the side that does not own the block, and from both
    // sides in one cycle
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, AddrCtrl, 32'h8), 1'b0, none));
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, AddrCtrl, 32'h4), 1'b0, none));
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, 12'h030, 32'h0000_00AA), 1'b0, none));
    dual_queue.push_back(dual_pair(1'b0, none, 1'b1, make(1'b1, 12'h030, 32'h0000_0055)));
    dual_queue.push_back(dual_pair(1'b0, none, 1'b1, make(1'b0, 12'h030, 32'h0)));
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, AddrCtrl, 32'h4), 1'b0, none));
    dual_queue.push_back(
        dual_pair(1'b1, make(1'b1, 12'h030, 32'h0000_0F0F), 1'b1, make(1'b1, 12'h030, 32'h0000_F0F0)
        ));
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, AddrCtrl, 32'h4), 1'b0, none));
    dual_queue.push_back(dual_pair(1'b0, none, 1'b1, make(1'b1, 12'h030, 32'h0000_3C3C)));
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, 12'h030, 32'h0000_C3C3), 1'b0, none));
    dual_queue.push_back(dual_pair(1'b0, none, 1'b1, make(1'b1, AddrCtrl, 32'h4)));
    dual_wait_idle();
    repeat (80) @(posedge clk);

    // Manufacturing registers: a claim by either side resets them first
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, AddrCtrl, 32'h8), 1'b0, none));
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, AddrCtrl, 32'h4), 1'b0, none));
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, 12'h114, 32'hDEAD_BEEF), 1'b0, none));
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, 12'h1B8, 32'h0000_7123), 1'b0, none));
    dual_queue.push_back(dual_pair(1'b0, none, 1'b1, make(1'b1, 12'h140, 32'h3)));
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, AddrCtrl, 32'h4), 1'b0, none));
    dual_queue.push_back(dual_pair(1'b0, none, 1'b1, make(1'b1, 12'h140, 32'h9)));
    dual_queue.push_back(dual_pair(1'b0, none, 1'b1, make(1'b1, 12'h140, 32'h8)));
    dual_queue.push_back(dual_pair(1'b0, none, 1'b1, make(1'b0, 12'h114, 32'h0)));
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, 12'h114, 32'h1), 1'b0, none));
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, AddrCtrl, 32'h4), 1'b0, none));
    dual_queue.push_back(dual_pair(
                         1'b1, make(1'b1, 12'h100, 32'h1111), 1'b1, make(1'b1, 12'h104, 32'h2222)));
    dual_queue.push_back(dual_pair(
                         1'b1, make(1'b0, 12'h070, 32'h0), 1'b1, make(1'b0, 12'h070, 32'h0)));
    dual_queue.push_back(dual_pair(
                         1'b1, make(1'b0, 12'h070, 32'h0), 1'b1, make(1'b0, 12'h06C, 32'h0)));
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, AddrCtrl, 32'h4), 1'b0, none));
    dual_wait_idle();
    repeat (80) @(posedge clk);

    // The guard's own lock against the TAP port, TAP owning the block
    while (dual_world.env.run_active || dual_world.starting || dual_world.env.run_lock ||
           dual_model.lock) begin
      @(posedge clk);
    end
    dual_world.hold = make_hold(ResultNone, 1'b0, 1'b0, 1'b0);
    repeat (2) @(posedge clk);
    dual_queue.push_back(dual_pair(1'b1, make(1'b1, AddrCtrl, 32'h4), 1'b0, none));
    dual_queue.push_back(dual_pair(1'b0, none, 1'b1, make(1'b1, 12'h010, 32'h0000_0004)));
    dual_wait_idle();
    dual_world.hold = make_hold(ResultNone, 1'b0, 1'b1, 1'b0);
    repeat (2) @(posedge clk);
    begin
      transfer_t tap_requests[$];
      push_config_writes(tap_requests, $urandom());
      push_config_reads(tap_requests);
      foreach (tap_requests[i]) begin
        dual_queue.push_back(dual_pair(1'b0, none, 1'b1, tap_requests[i]));
      end
      dual_queue.push_back(dual_pair(1'b0, none, 1'b1, make(1'b1, AddrCtrl, 32'h1)));
      dual_queue.push_back(dual_pair(1'b0, none, 1'b1, make(1'b1, AddrCtrl, 32'h4)));
      dual_queue.push_back(dual_pair(1'b0, none, 1'b1, make(1'b1, AddrCtrl, 32'h8)));
      dual_queue.push_back(dual_pair(1'b0, none, 1'b1, make(1'b1, AddrCtrl, 32'h2)));
      dual_queue.push_back(dual_pair(1'b0, none, 1'b1, make(1'b0, 12'h00C, 32'h0)));
      // APB may release a TAP owner, but not under the lock
      dual_queue.push_back(dual_pair(1'b1, make(1'b1, AddrCtrl, 32'h4), 1'b0, none));
      dual_queue.push_back(dual_pair(1'b1, make(1'b1, AddrCtrl, 32'h8), 1'b0, none));
      dual_wait_idle();
      dual_world.hold = make_hold(ResultNone, 1'b0, 1'b0, 1'b0);
      repeat (2) @(posedge clk);
      foreach (tap_requests[i]) begin
        dual_queue.push_back(dual_pair(1'b0, none, 1'b1, tap_requests[i]));
      end
      dual_queue.push_back(dual_pair(1'b0, none, 1'b1, make(1'b1, AddrCtrl, 32'h4)));
      dual_wait_idle();
    end
    dual_world.hold.enable = 1'b0;
    repeat (2) @(posedge clk);

    for (int unsigned n = 0; n < RandomTransfers; n++) begin
      dual_queue.push_back(
          dual_pair(
          1'($urandom_range(0, 1)), random_transfer(), 1'($urandom_range(0, 1)), random_transfer()
          ));
      if (n % 500 == 499) begin
        dual_queue.push_back(dual_pair(1'b1, make(1'b1, AddrCtrl, 32'h8), 1'b0, none));
        dual_queue.push_back(dual_pair(1'b1, make(1'b1, AddrCtrl, 32'h4), 1'b0, none));
        dual_queue.push_back(dual_pair(
                             1'b1, make(1'b1, AddrCtrl, 32'h1), 1'b1, make(1'b1, AddrCtrl, 32'h1)));
      end
    end
    dual_wait_idle();

    $display("refused %0d, config writes %0d, starts %0d, starts refused for the log %0d",
             count_refused, count_accepted_write, count_start, count_start_refused_log);
    $display("same cycle %0d, both START %0d, TAP takes with reset %0d, reset in access %0d",
             count_same_cycle, count_same_start, count_take_reset, count_reset_meet);
    $display("manufacturing writes %0d, pops %0d, refused pops %0d, TAP waits behind APB twice %0d",
             count_mfg_write, count_pop, count_pop_refused, count_tap_waited);
    $display("watchdog writes below the minimum %0d, at the minimum %0d", count_wdog_short,
             count_wdog_at_minimum);
    $display("TP_ENABLE accepted %0d, refused under the run lock %0d, from the non-owner %0d",
             count_tp_write, count_tp_refused_lock, count_tp_refused_owner);
    $display("TP_ENABLE cleared by a take %0d, TP_APPLIED reads %0d", count_tp_cleared_by_take,
             count_tp_applied_read);
    $display("guard lock alone, APB and TAP: configuration refused %0d %0d, TP_ENABLE %0d %0d",
             count_guard_config[0], count_guard_config[1], count_guard_tp[0], count_guard_tp[1]);
    $display("START refused %0d %0d, RELEASE refused %0d %0d, LOG_CLEAR accepted %0d %0d",
             count_guard_start[0], count_guard_start[1], count_guard_release[0],
             count_guard_release[1], count_guard_clear[0], count_guard_clear[1]);
    $display("STATUS reads under the guard lock %0d, refused in the safe state %0d",
             count_guard_status, count_safe_refused);
    $display("RESULT codes read %04x, class codes read %04x", result_codes_read, class_codes_read);
    if (count_start == 0 || count_start_refused_log == 0 || count_same_start == 0 ||
        count_take_reset == 0 || count_reset_meet == 0 || count_accepted_write == 0 ||
        count_mfg_write == 0 || count_pop == 0 || count_pop_refused == 0 ||
        count_tap_waited == 0 || count_wdog_short == 0 || count_wdog_at_minimum == 0 ||
        count_tp_write == 0 || count_tp_refused_lock == 0 || count_tp_refused_owner == 0 ||
        count_tp_cleared_by_take == 0 || count_tp_applied_read == 0 ||
        count_guard_status == 0 || count_safe_refused == 0 || result_codes_read != '1 ||
        (class_codes_read & ResultCodesDefined) != ResultCodesDefined) begin
      report_error("a directed case never happened");
    end
    for (int side = 0; side < 2; side++) begin
      if (count_guard_config[side] == 0 || count_guard_tp[side] == 0 ||
          count_guard_start[side] == 0 || count_guard_release[side] == 0 ||
          count_guard_clear[side] == 0) begin
        report_error($sformatf(
                     "a guard lock case never happened on the %s side", side ? "TAP" : "APB"));
      end
    end
    if (error_count != 0) begin
      $display("FAIL: %0d errors", error_count);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
