// TAP unit testbench
//
// We drive uvl_access bit by bit from a JTAG driver with its own model of the
// IEEE 1149.1 state machine, and over APB. Every tck cycle checks tap_tdo_en
// and tap_tdo against the model. The directed cases cover the instruction
// capture, IDCODE, BYPASS, the TMS reset, REG_ACCESS reads and writes with the
// refusal rules from both sides, the manufacturing and FIFO registers, OVERRUN,
// trst_n in mid-access and a request held through rst_n, the guard's own run
// lock, and the RESULT and CLASS codes. Small sequencer, log and fail FIFO
// models answer the commands and the pops.
module tb_tap;
  timeunit 1ps; timeprecision 1ps;
  import uvl_pkg::*;

  localparam int unsigned ClkHalfPeriod = 1562;
  localparam int unsigned TckHalf40MHz = 12500;
  localparam longint unsigned WatchdogCycles = 3_000_000;

  // Expected values, from the specification
  localparam logic [31:0] IdcodeValue = 32'h1554_2001;
  localparam logic [4:0] IrCaptureValue = 5'b00001;
  localparam logic [4:0] InstrIdcode = 5'h01;
  localparam logic [4:0] InstrRegAccess = 5'h10;
  localparam logic [4:0] InstrBypass = 5'h1F;
  localparam logic [31:0] IdValue = 32'h5556_4C42;
  localparam logic [31:0] VersionValue = 32'h0001_0005;
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrVersion = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrStatus = 12'h00C;
  localparam logic [11:0] AddrMode = 12'h010;
  localparam logic [11:0] AddrRun = 12'h014;
  localparam logic [11:0] AddrCapture = 12'h018;
  localparam logic [11:0] AddrDroop = 12'h01C;
  localparam logic [11:0] AddrWdogQch = 12'h020;
  localparam logic [11:0] AddrWdogOtp = 12'h024;
  localparam logic [11:0] AddrWdogReset = 12'h028;
  localparam logic [11:0] AddrWdogProgress = 12'h02C;
  localparam logic [11:0] AddrTpEnable = 12'h030;
  localparam logic [11:0] AddrResult = 12'h040;
  localparam logic [11:0] AddrClassLo = 12'h048;
  localparam logic [11:0] AddrClassHi = 12'h04C;
  localparam logic [11:0] AddrDiagRun = 12'h060;
  localparam logic [11:0] AddrDiagClean = 12'h064;
  localparam logic [11:0] AddrFifoStatus = 12'h068;
  localparam logic [11:0] AddrFifoHead = 12'h06C;
  localparam logic [11:0] AddrFifoPop = 12'h070;
  localparam logic [11:0] AddrMfgMask3 = 12'h10C;
  localparam logic [11:0] AddrMfgCount = 12'h140;
  localparam logic [11:0] AddrMfgSel2 = 12'h1A0;
  localparam logic [11:0] AddrMfgLo2 = 12'h1A4;
  localparam logic [11:0] AddrMfgHi2 = 12'h1A8;
  localparam logic [11:0] AddrMfgGap2 = 12'h1AC;
  localparam logic [31:0] RunReset = 32'h00C8_FF0F;
  localparam logic [31:0] DroopReset = 32'h1000_0040;
  localparam logic [31:0] CtrlStart = 32'h1;
  localparam logic [31:0] CtrlAbort = 32'h2;
  localparam logic [31:0] CtrlRelease = 32'h4;
  localparam logic [31:0] CtrlLogClear = 32'h8;

  // Clocks and resets
  logic            clk = 1'b0;
  logic            clk_run = 1'b1;
  logic            tck = 1'b0;
  logic            rst_n = 1'b1;
  logic            trst_n = 1'b1;
  int unsigned     tck_half = TckHalf40MHz;
  longint unsigned cycle_count = 0;
  int unsigned     seed = 1;
  int unsigned     error_count = 0;

  // clk stops low while clk_run is low
  always begin
    #(ClkHalfPeriod);
    if (clk_run || clk) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WatchdogCycles) begin
      $display("FAIL: cycle watchdog after %0d cycles", cycle_count);
      $fatal(1);
    end
  end

  task automatic report_error(input string message);
    error_count++;
    $display("ERROR at %0t: %s", $time, message);
    if (error_count > 30) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endtask

  task automatic check_eq(input string name, input logic [63:0] got, input logic [63:0] expected);
    if (got !== expected) begin
      report_error($sformatf("%s: got 0x%0h, expected 0x%0h", name, got, expected));
    end
  endtask

  // Design under test
  logic           [APB_ADDR_W-1:0] apb_paddr = '0;
  logic                            apb_psel = 1'b0;
  logic                            apb_penable = 1'b0;
  logic                            apb_pwrite = 1'b0;
  logic           [APB_DATA_W-1:0] apb_pwdata = '0;
  logic           [           3:0] apb_pstrb = 4'hF;
  logic           [           2:0] apb_pprot = 3'b001;
  logic           [APB_DATA_W-1:0] apb_prdata;
  logic                            apb_pready;
  logic                            apb_pslverr;
  logic                            tap_tms = 1'b1;
  logic                            tap_tdi = 1'b0;
  logic                            tap_tdo;
  logic                            tap_tdo_en;
  status_t                         env_status;
  log_t                            env_log;
  store_guard_t                    env_store;
  diag_access_t                    env_diag;
  stream_status_t                  env_stream;
  cfg_t                            access_unit_cfg;
  cfg_len_t                        access_guard_cfg_inv;
  cmd_t                            access_unit_cmd;
  access_xmask_t                   access_xmask_mfg;
  access_diag_t                    access_diag_pop;

  uvl_access u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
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
      .seq_access_status   (env_status),
      .guard_access_log    (env_log),
      .store_access_status (env_store),
      .diag_access_status  (env_diag),
      .store_access_stream (env_stream),
      .access_unit_cfg     (access_unit_cfg),
      .access_guard_cfg_inv(access_guard_cfg_inv),
      .access_unit_cmd     (access_unit_cmd),
      .access_xmask_mfg    (access_xmask_mfg),
      .access_diag_pop     (access_diag_pop)
  );

  bind uvl_access_regs uvl_cover_access u_cover_access (.*);
  bind uvl_handshake uvl_cover_handshake u_cover_handshake (.*);
  bind uvl_access uvl_access_check u_access_check (.*);
  bind uvl_tap uvl_tap_check u_tap_check (.*);
  // verilog_format: off
  bind uvl_handshake uvl_handshake_check #(.REQ_WIDTH(REQ_WIDTH), .RSP_WIDTH(RSP_WIDTH)) u_handshake_check (.*);
  // verilog_format: on

  //--------------------------------------------------------------------------
  // Sequencer, log and fail FIFO models
  //--------------------------------------------------------------------------
  logic        run_active = 1'b0;
  int unsigned start_delay = 0;
  bit          starting = 1'b0;
  bit          run_end_request = 1'b0;
  int unsigned abort_left = 0;
  result_e     result = RESULT_NONE;
  // A directed case can hold the log's error, classes and the guard's lock
  bit          log_held = 1'b0;
  bit          log_held_error = 1'b0;
  bit          guard_lock = 1'b0;
  result_e     log_class              [16];
  int unsigned start_count = 0;
  int unsigned start_tap_count = 0;
  int unsigned abort_count = 0;
  int unsigned abort_apb_count = 0;
  int unsigned clear_count = 0;
  fail_entry_t fifo                   [ $];
  int unsigned pop_count = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_active = 1'b0;
      starting   = 1'b0;
      result     = RESULT_NONE;
      abort_left = 0;
    end else begin
      if (access_unit_cmd.start) begin
        start_count++;
        if (access_unit_cmd.requester == REQUESTER_TAP) start_tap_count++;
        starting    = 1'b1;
        start_delay = 2;
      end else if (starting) begin
        if (start_delay == 0) begin
          starting   = 1'b0;
          run_active = 1'b1;
          result     = RESULT_RUNNING;
        end else begin
          start_delay--;
        end
      end else if (run_active) begin
        if (abort_left != 0) begin
          abort_left--;
          if (abort_left == 0) begin
            run_active = 1'b0;
            result     = RESULT_ABORTED;
          end
        end else if (run_end_request) begin
          run_active = 1'b0;
          result     = RESULT_PASS;
        end
      end
      if (access_unit_cmd.abort) begin
        abort_count++;
        if (access_unit_cmd.requester == REQUESTER_APB) abort_apb_count++;
        if (run_active && abort_left == 0) abort_left = 3;
      end
      if (access_unit_cmd.log_clear) begin
        clear_count++;
        result = RESULT_NONE;
      end
      if (access_diag_pop.pop) begin
        pop_count++;
        if (fifo.size() == 0) begin
          report_error("pop with the FIFO empty");
        end else begin
          void'(fifo.pop_front());
        end
      end
    end
    env_status.run_active <= run_active;
    env_status.isol_busy <= 1'b0;
    env_status.interval <= '0;
    env_status.pattern <= '0;
    env_log <= '0;
    env_log.result <= result;
    env_log.error         <= log_held ? log_held_error : (result != RESULT_NONE) &&
        (result != RESULT_PASS) && (result != RESULT_RUNNING);
    env_log.run_lock <= guard_lock;
    for (int n = 0; n < 16; n++) begin
      env_log.interval_class[n] <= log_held ? log_class[n] : RESULT_NONE;
    end
  end

  assign env_stream = '{active: 1'b1, interval: 4'd9, words: 16'h0321};

  always_comb begin
    env_diag            = '0;
    env_diag.head_valid = fifo.size() != 0;
    env_diag.head       = (fifo.size() != 0) ? fifo[0] : '0;
    env_diag.count      = FAIL_COUNT_W'(fifo.size());
    env_diag.dropped    = 16'h0123;
    env_diag.rerun      = 16'h8421;
    env_diag.no_table   = 16'h0102;
    env_diag.clean      = 16'h0400;
  end

  assign env_store = '0;

  //--------------------------------------------------------------------------
  // APB driver
  //--------------------------------------------------------------------------
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     output bit error, output logic [31:0] rdata);
    int unsigned waited;
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = wdata;
    @(negedge clk);
    apb_penable = 1'b1;
    waited      = 0;
    while (!apb_pready && waited < 10_000) begin
      @(negedge clk);
      waited++;
    end
    error = apb_pslverr;
    rdata = apb_prdata;
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_expect(input string name, input bit write, input logic [11:0] addr,
                            input logic [31:0] wdata, input bit error_expected,
                            input logic [31:0] rdata_expected);
    bit          error;
    logic [31:0] rdata;
    apb(write, addr, wdata, error, rdata);
    check_eq({name, " pslverr"}, 64'(error), 64'(error_expected));
    if (!write && !error) check_eq({name, " prdata"}, 64'(rdata), 64'(rdata_expected));
  endtask

  function automatic logic [31:0] status_owner(input logic [31:0] status);
    return status & 32'h3;
  endfunction

  task automatic expect_owner(input string name, input int unsigned owner);
    bit          error;
    logic [31:0] rdata;
    apb(1'b0, AddrStatus, '0, error, rdata);
    check_eq({name, " STATUS.OWNER"}, 64'(status_owner(rdata)), 64'(owner));
  endtask

  //--------------------------------------------------------------------------
  // JTAG driver with its own state model
  //--------------------------------------------------------------------------
  typedef enum int {
    J_RESET,
    J_IDLE,
    J_SELECT_DR,
    J_CAPTURE_DR,
    J_SHIFT_DR,
    J_EXIT1_DR,
    J_PAUSE_DR,
    J_EXIT2_DR,
    J_UPDATE_DR,
    J_SELECT_IR,
    J_CAPTURE_IR,
    J_SHIFT_IR,
    J_EXIT1_IR,
    J_PAUSE_IR,
    J_EXIT2_IR,
    J_UPDATE_IR
  } jtag_state_e;

  jtag_state_e jtag_state = J_RESET;
  int unsigned tck_cycles = 0;
  int unsigned reset_hold_edges = 0;

  function automatic jtag_state_e jtag_next(input jtag_state_e state, input bit tms);
    case (state)
      J_RESET:      return tms ? J_RESET : J_IDLE;
      J_IDLE:       return tms ? J_SELECT_DR : J_IDLE;
      J_SELECT_DR:  return tms ? J_SELECT_IR : J_CAPTURE_DR;
      J_CAPTURE_DR: return tms ? J_EXIT1_DR : J_SHIFT_DR;
      J_SHIFT_DR:   return tms ? J_EXIT1_DR : J_SHIFT_DR;
      J_EXIT1_DR:   return tms ? J_UPDATE_DR : J_PAUSE_DR;
      J_PAUSE_DR:   return tms ? J_EXIT2_DR : J_PAUSE_DR;
      J_EXIT2_DR:   return tms ? J_UPDATE_DR : J_SHIFT_DR;
      J_UPDATE_DR:  return tms ? J_SELECT_DR : J_IDLE;
      J_SELECT_IR:  return tms ? J_RESET : J_CAPTURE_IR;
      J_CAPTURE_IR: return tms ? J_EXIT1_IR : J_SHIFT_IR;
      J_SHIFT_IR:   return tms ? J_EXIT1_IR : J_SHIFT_IR;
      J_EXIT1_IR:   return tms ? J_UPDATE_IR : J_PAUSE_IR;
      J_PAUSE_IR:   return tms ? J_EXIT2_IR : J_PAUSE_IR;
      J_EXIT2_IR:   return tms ? J_UPDATE_IR : J_SHIFT_IR;
      default:      return tms ? J_SELECT_DR : J_IDLE;
    endcase
  endfunction

  // One tck cycle: inputs set while tck is low, outputs checked before the
  // rising edge and again before the falling edge
  task automatic tck_cycle(input bit tms, input bit tdi, output bit tdo);
    bit shifting;
    tap_tms = tms;
    tap_tdi = tdi;
    #(tck_half);
    shifting = (jtag_state == J_SHIFT_DR) || (jtag_state == J_SHIFT_IR);
    tdo      = tap_tdo;
    if (tap_tdo_en !== shifting) begin
      report_error($sformatf("tap_tdo_en %b in state %s", tap_tdo_en, jtag_state.name()));
    end
    if (!shifting && tap_tdo !== 1'b0) begin
      report_error($sformatf("tap_tdo %b while not shifting", tap_tdo));
    end
    tck = 1'b1;
    if (reset_hold_edges != 0) begin
      reset_hold_edges--;
    end else begin
      jtag_state = jtag_next(jtag_state, tms);
    end
    tck_cycles++;
    #(tck_half);
    if (tap_tdo !== tdo) begin
      report_error("tap_tdo changed on the rising edge");
    end
    tck = 1'b0;
  endtask

  task automatic tms_step(input bit tms);
    bit tdo;
    tck_cycle(tms, 1'($urandom()), tdo);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) tms_step(1'b0);
  endtask

  task automatic tms_reset();
    repeat (5) tms_step(1'b1);
    if (jtag_state != J_RESET) report_error("model not in Test-Logic-Reset");
    tms_step(1'b0);
  endtask

  // The TAP stays in Test-Logic-Reset for two rising edges after trst_n, and
  // the tester holds tap_tms high for them
  localparam int unsigned TrstHoldEdges = 2;

  task automatic trst_release();
    jtag_state       = J_RESET;
    reset_hold_edges = TrstHoldEdges;
    trst_n           = 1'b1;
  endtask

  task automatic trst_pulse(input int unsigned width);
    trst_n = 1'b0;
    #(width);
    trst_release();
    repeat (TrstHoldEdges) tms_step(1'b1);
  endtask

  // From Run-Test/Idle back to Run-Test/Idle through Shift-IR
  task automatic shift_ir(input logic [4:0] instr, output logic [4:0] captured);
    bit tdo;
    tms_step(1'b1);
    tms_step(1'b1);
    tms_step(1'b0);
    tms_step(1'b0);
    for (int unsigned i = 0; i < 5; i++) begin
      tck_cycle(i == 4, instr[i], tdo);
      captured[i] = tdo;
    end
    tms_step(1'b1);
    tms_step(1'b0);
  endtask

  // From Run-Test/Idle back to Run-Test/Idle through Shift-DR
  task automatic shift_dr(input int unsigned length, input logic [63:0] data,
                          output logic [63:0] captured);
    bit tdo;
    captured = '0;
    tms_step(1'b1);
    tms_step(1'b0);
    tms_step(1'b0);
    for (int unsigned i = 0; i < length; i++) begin
      tck_cycle(i == length - 1, data[i], tdo);
      captured[i] = tdo;
    end
    tms_step(1'b1);
    tms_step(1'b0);
  endtask

  // Shift-DR with a pause after the first bits, resumed through Exit2-DR
  task automatic shift_dr_paused(input int unsigned length, input int unsigned first,
                                 input logic [63:0] data, output logic [63:0] captured);
    bit tdo;
    captured = '0;
    tms_step(1'b1);
    tms_step(1'b0);
    tms_step(1'b0);
    for (int unsigned i = 0; i < length; i++) begin
      tck_cycle(i == first - 1 || i == length - 1, data[i], tdo);
      captured[i] = tdo;
      if (i == first - 1) begin
        tms_step(1'b0);
        tms_step(1'b0);
        tms_step(1'b0);
        tms_step(1'b1);
        if (jtag_state != J_EXIT2_DR) report_error("model not in Exit2-DR");
        tms_step(1'b0);
      end
    end
    tms_step(1'b1);
    tms_step(1'b0);
  endtask

  // Shift-IR with a pause, resumed through Exit2-IR, and a DR scan that
  // leaves Pause-DR for Update-DR
  task automatic shift_ir_paused(input logic [4:0] instr, output logic [4:0] captured);
    bit tdo;
    tms_step(1'b1);
    tms_step(1'b1);
    tms_step(1'b0);
    tms_step(1'b0);
    for (int unsigned i = 0; i < 5; i++) begin
      tck_cycle(i == 1 || i == 4, instr[i], tdo);
      captured[i] = tdo;
      if (i == 1) begin
        tms_step(1'b0);
        tms_step(1'b0);
        tms_step(1'b1);
        if (jtag_state != J_EXIT2_IR) report_error("model not in Exit2-IR");
        tms_step(1'b0);
      end
    end
    tms_step(1'b1);
    tms_step(1'b0);
  endtask

  // REG_ACCESS scan, returning the status of the previous access
  typedef struct packed {
    logic [9:0]  pad;
    logic        overrun;
    logic        busy;
    logic        error;
    logic [31:0] rdata;
  } access_status_t;

  task automatic tap_scan(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input int unsigned idle_cycles, output access_status_t status);
    logic [63:0] captured;
    shift_dr(45, 64'({write, addr, wdata}), captured);
    status = access_status_t'(captured[44:0]);
    idle(idle_cycles);
  endtask

  function automatic int unsigned access_idle_cycles();
    return (tck_half < TckHalf40MHz) ? 100_000 / (2 * tck_half) : 1;
  endfunction

  // An access and its answer, read by a harmless second scan. At 40 MHz and
  // below two idle cycles are enough, and at a faster tck we wait 100 ns. The
  // second scan starts an access of its own, so it waits as long, and the
  // first scan of the next access never meets BUSY.
  task automatic tap_expect(input string name, input bit write, input logic [11:0] addr,
                            input logic [31:0] wdata, input bit error_expected,
                            input logic [31:0] rdata_expected);
    access_status_t status;
    int unsigned    idle_cycles;
    idle_cycles = access_idle_cycles();
    tap_scan(write, addr, wdata, idle_cycles, status);
    check_eq({name, " started without OVERRUN"}, 64'(status.busy), 0);
    tap_scan(1'b0, AddrId, '0, idle_cycles, status);
    check_eq({name, " OVERRUN"}, 64'(status.overrun), 0);
    check_eq({name, " BUSY"}, 64'(status.busy), 0);
    check_eq({name, " ERROR"}, 64'(status.error), 64'(error_expected));
    check_eq({name, " RDATA"}, 64'(status.rdata),
             error_expected || write ? 0 : 64'(rdata_expected));
    check_eq({name, " pad"}, 64'(status.pad), 0);
  endtask

  // Fail FIFO entry
  function automatic fail_entry_t entry_of(input int unsigned n);
    fail_entry_t entry;
    entry.interval = 4'(n + 3);
    entry.pattern  = 8'(17 * n + 5);
    entry.groups   = 32'hA5A5_0000 | 32'(n);
    return entry;
  endfunction

  //--------------------------------------------------------------------------
  // Cases
  //--------------------------------------------------------------------------
  task automatic case_identification();
    logic           [ 4:0] ir;
    logic           [63:0] captured;
    logic           [63:0] pattern;
    access_status_t        status;

    // Test-Logic-Reset selects IDCODE
    trst_pulse($urandom_range(1, 40_000));
    idle(1);
    shift_dr(32, 64'h0, captured);
    check_eq("IDCODE after reset", captured[31:0], 64'(IdcodeValue));
    pattern = {$urandom(), $urandom()};
    shift_dr(64, pattern, captured);
    check_eq("IDCODE then TDI", captured, {pattern[31:0], IdcodeValue});

    // Instruction capture
    shift_ir(InstrIdcode, ir);
    check_eq("Capture-IR", 64'(ir), 64'(IrCaptureValue));

    // BYPASS for 0x1F and for codes without a register
    for (int unsigned code = 0; code < 32; code++) begin
      if (code == InstrIdcode || code == InstrRegAccess) continue;
      if (code != InstrBypass && code % 5 != 0) continue;
      shift_ir(5'(code), ir);
      check_eq("Capture-IR before BYPASS", 64'(ir), 64'(IrCaptureValue));
      pattern = 64'({$urandom()});
      shift_dr(33, pattern, captured);
      check_eq($sformatf("BYPASS code 0x%02x", code), captured[32:0], {pattern[31:0], 1'b0});
    end

    // Scans with pauses
    shift_ir_paused(InstrIdcode, ir);
    check_eq("Capture-IR with a pause", 64'(ir), 64'(IrCaptureValue));
    pattern = {$urandom(), $urandom()};
    shift_dr_paused(48, 11, pattern, captured);
    check_eq("IDCODE with a pause", captured[47:0], {pattern[15:0], IdcodeValue});
    shift_ir_paused(InstrBypass, ir);
    pattern = 64'({$urandom()});
    shift_dr_paused(20, 7, pattern, captured);
    check_eq("BYPASS with a pause", captured[19:0], {pattern[18:0], 1'b0});

    // Five TMS-high edges from Pause-DR select IDCODE again
    shift_ir(InstrBypass, ir);
    tms_step(1'b1);
    tms_step(1'b0);
    tms_step(1'b0);
    tms_step(1'b1);
    tms_step(1'b0);
    if (jtag_state != J_PAUSE_DR) report_error("model not in Pause-DR");
    tms_reset();
    shift_dr(32, 64'h0, captured);
    check_eq("IDCODE after the TMS reset", captured[31:0], 64'(IdcodeValue));

    // REG_ACCESS after reset captures zeros, then reads
    shift_ir(InstrRegAccess, ir);
    tap_scan(1'b0, AddrId, '0, access_idle_cycles(), status);
    check_eq("REG_ACCESS first capture", 64'(status), 0);
    tap_expect("ID over the TAP", 1'b0, AddrId, '0, 1'b0, IdValue);
    tap_expect("VERSION over the TAP", 1'b0, AddrVersion, '0, 1'b0, VersionValue);
    tap_expect("RUN over the TAP", 1'b0, AddrRun, '0, 1'b0, RunReset);
  endtask

  // A REG_ACCESS write shifted with a pause and updated from Exit2-DR
  task automatic case_paused_access();
    logic           [63:0] captured;
    access_status_t        status;
    bit                    tdo;
    logic           [44:0] request;
    request = {1'b1, AddrDroop, 32'h0BAD_0123};
    tms_step(1'b1);
    tms_step(1'b0);
    tms_step(1'b0);
    for (int unsigned i = 0; i < 45; i++) begin
      tck_cycle(i == 44 || i == 29, request[i], tdo);
      if (i == 29) begin
        tms_step(1'b0);
        tms_step(1'b1);
        tms_step(1'b0);
      end
    end
    tms_step(1'b0);
    tms_step(1'b1);
    if (jtag_state != J_EXIT2_DR) report_error("model not in Exit2-DR");
    tms_step(1'b1);
    tms_step(1'b0);
    idle(1);
    tap_scan(1'b0, AddrDroop, '0, 1, status);
    check_eq("paused write answered", 64'(status), 0);
    tap_scan(1'b0, AddrId, '0, 1, status);
    check_eq("paused write applied", 64'(status), 32'h0BAD_0123);
    tap_expect("TAP RELEASE", 1'b1, AddrCtrl, CtrlRelease, 1'b0, 0);
  endtask

  // TAP owns, APB is refused and can still abort and release
  task automatic case_tap_owner();
    tap_expect("TAP RUN write takes ownership", 1'b1, AddrRun, 32'h0010_0203, 1'b0, 0);
    expect_owner("after the TAP write", 2);
    tap_expect("TAP RUN read", 1'b0, AddrRun, '0, 1'b0, 32'h0010_0203);
    apb_expect("APB RUN write refused", 1'b1, AddrRun, 32'h0020_0101, 1'b1, 0);
    apb_expect("APB START refused", 1'b1, AddrCtrl, CtrlStart, 1'b1, 0);
    apb_expect("APB RUN read", 1'b0, AddrRun, '0, 1'b0, 32'h0010_0203);
    apb_expect("APB ABORT idle", 1'b1, AddrCtrl, CtrlAbort, 1'b0, 0);
    tap_expect("TAP START", 1'b1, AddrCtrl, CtrlStart, 1'b0, 0);
    check_eq("START from the TAP", 64'(start_tap_count), 1);
    tap_expect("TAP RUN write in a run", 1'b1, AddrRun, 32'h0010_0204, 1'b1, 0);
    tap_expect("TAP START in a run", 1'b1, AddrCtrl, CtrlStart, 1'b1, 0);
    tap_expect("TAP RELEASE in a run", 1'b1, AddrCtrl, CtrlRelease, 1'b1, 0);
    tap_expect("TAP LOG_CLEAR in a run", 1'b1, AddrCtrl, CtrlLogClear, 1'b1, 0);
    apb_expect("APB ABORT in a run", 1'b1, AddrCtrl, CtrlAbort, 1'b0, 0);
    check_eq("ABORT from APB", 64'(abort_apb_count), 1);
    repeat (20) @(posedge clk);
    tap_expect("RESULT aborted", 1'b0, AddrResult, '0, 1'b0, 32'h14);
    tap_expect("TAP START with the log set", 1'b1, AddrCtrl, CtrlStart, 1'b1, 0);
    tap_expect("TAP LOG_CLEAR as owner", 1'b1, AddrCtrl, CtrlLogClear, 1'b0, 0);
    tap_expect("TAP RELEASE as owner", 1'b1, AddrCtrl, CtrlRelease, 1'b0, 0);
    expect_owner("after the TAP release", 0);

    // A TAP START while unowned claims, and the TAP can abort its own run
    tap_expect("TAP START unowned", 1'b1, AddrCtrl, CtrlStart, 1'b0, 0);
    expect_owner("after the TAP start", 2);
    apb_expect("RUN back to reset after the claim", 1'b0, AddrRun, '0, 1'b0, RunReset);
    tap_expect("TAP ABORT as owner", 1'b1, AddrCtrl, CtrlAbort, 1'b0, 0);
    check_eq("ABORT from the TAP", 64'(abort_count - abort_apb_count), 1);
    repeat (20) @(posedge clk);
    apb_expect("APB LOG_CLEAR", 1'b1, AddrCtrl, CtrlLogClear, 1'b0, 0);
    apb_expect("APB RELEASE of the TAP", 1'b1, AddrCtrl, CtrlRelease, 1'b0, 0);
    expect_owner("after the APB release", 0);
  endtask

  // APB owns, the TAP is refused
  task automatic case_apb_owner();
    apb_expect("APB MODE write takes ownership", 1'b1, AddrMode, 32'h0000_0004, 1'b0, 0);
    expect_owner("after the APB write", 1);
    tap_expect("TAP RUN write refused", 1'b1, AddrRun, 32'h0010_0203, 1'b1, 0);
    tap_expect("TAP MFG write refused", 1'b1, AddrMfgMask3, 32'h1234_5678, 1'b1, 0);
    tap_expect("TAP START refused", 1'b1, AddrCtrl, CtrlStart, 1'b1, 0);
    tap_expect("TAP ABORT refused", 1'b1, AddrCtrl, CtrlAbort, 1'b1, 0);
    tap_expect("TAP RELEASE refused", 1'b1, AddrCtrl, CtrlRelease, 1'b1, 0);
    tap_expect("TAP LOG_CLEAR refused", 1'b1, AddrCtrl, CtrlLogClear, 1'b1, 0);
    tap_expect("TAP write to ID", 1'b1, AddrId, 32'h1, 1'b1, 0);
    tap_expect("TAP CTRL with two bits", 1'b1, AddrCtrl, 32'h5, 1'b1, 0);
    tap_expect("TAP read of a gap", 1'b0, AddrMfgGap2, '0, 1'b1, 0);
    tap_expect("TAP read of STATUS", 1'b0, AddrStatus, '0, 1'b0, 32'h1);
    tap_expect("TAP MODE read", 1'b0, AddrMode, '0, 1'b0, 32'h4);
    apb_expect("APB RELEASE", 1'b1, AddrCtrl, CtrlRelease, 1'b0, 0);
    expect_owner("after the APB release", 0);
    tap_expect("TAP LOG_CLEAR unowned", 1'b1, AddrCtrl, CtrlLogClear, 1'b0, 0);
  endtask

  // Manufacturing registers over the TAP, reset on the claim
  task automatic case_mfg();
    logic [NUM_CHAINS-1:0] mask;
    apb_expect("APB MFG mask write", 1'b1, AddrMfgMask3 + 4, 32'hFFFF_0000, 1'b0, 0);
    apb_expect("APB RELEASE", 1'b1, AddrCtrl, CtrlRelease, 1'b0, 0);
    tap_expect("TAP MFG mask write claims", 1'b1, AddrMfgMask3, 32'h1234_5678, 1'b0, 0);
    mask         = '0;
    mask[127:96] = 32'h1234_5678;
    check_eq("mask after the claim", 64'(access_xmask_mfg.mask != mask), 0);
    tap_expect("TAP mask read", 1'b0, AddrMfgMask3, '0, 1'b0, 32'h1234_5678);
    tap_expect("TAP mask 4 read", 1'b0, AddrMfgMask3 + 4, '0, 1'b0, 0);
    tap_expect("TAP count 9", 1'b1, AddrMfgCount, 32'd9, 1'b1, 0);
    tap_expect("TAP count 8", 1'b1, AddrMfgCount, 32'd8, 1'b0, 0);
    tap_expect("TAP count read", 1'b0, AddrMfgCount, '0, 1'b0, 32'd8);
    tap_expect("TAP SEL 2", 1'b1, AddrMfgSel2, 32'hFFFF_5ABC, 1'b0, 0);
    tap_expect("TAP LO 2", 1'b1, AddrMfgLo2, 32'hCAFE_0001, 1'b0, 0);
    tap_expect("TAP HI 2", 1'b1, AddrMfgHi2, 32'h8000_BEEF, 1'b0, 0);
    tap_expect("TAP SEL 2 read", 1'b0, AddrMfgSel2, '0, 1'b0, 32'h0000_5ABC);
    tap_expect("TAP HI 2 read", 1'b0, AddrMfgHi2, '0, 1'b0, 32'h8000_BEEF);
    check_eq("override count", 64'(access_xmask_mfg.override_count), 8);
    check_eq("override 2 pattern", 64'(access_xmask_mfg.overrides[2].pattern), 64'hABC);
    check_eq("override 2 group", 64'(access_xmask_mfg.overrides[2].group), 5);
    check_eq("override 2 word", 64'(access_xmask_mfg.overrides[2].word), 64'h8000_BEEF_CAFE_0001);
    check_eq("override 1 word", 64'(access_xmask_mfg.overrides[1].word), 0);
    tap_expect("TAP RELEASE", 1'b1, AddrCtrl, CtrlRelease, 1'b0, 0);
    apb_expect("APB START claims", 1'b1, AddrCtrl, CtrlStart, 1'b0, 0);
    check_eq("mask after the APB claim", 64'(access_xmask_mfg.mask != '0), 0);
    check_eq("count after the APB claim", 64'(access_xmask_mfg.override_count), 0);
    run_end_request = 1'b1;
    repeat (20) @(posedge clk);
    run_end_request = 1'b0;
    apb_expect("APB LOG_CLEAR", 1'b1, AddrCtrl, CtrlLogClear, 1'b0, 0);
    apb_expect("APB RELEASE", 1'b1, AddrCtrl, CtrlRelease, 1'b0, 0);
  endtask

  // Diagnostic views and the FIFO pop from both sides
  task automatic case_fifo();
    int unsigned pops_before;
    for (int unsigned n = 0; n < 3; n++) fifo.push_back(entry_of(n));
    pops_before = pop_count;
    tap_expect("DIAG_RUN", 1'b0, AddrDiagRun, '0, 1'b0, 32'h0102_8421);
    tap_expect("DIAG_CLEAN", 1'b0, AddrDiagClean, '0, 1'b0, 32'h0000_0400);
    tap_expect("FIFO_STATUS", 1'b0, AddrFifoStatus, '0, 1'b0, 32'h0123_0003);
    tap_expect("FIFO_HEAD", 1'b0, AddrFifoHead, '0, 1'b0, 32'h0005_0301);
    check_eq("no pop from the head", 64'(pop_count - pops_before), 0);
    tap_expect("FIFO_POP 0 over the TAP", 1'b0, AddrFifoPop, '0, 1'b0, entry_of(0).groups);
    check_eq("one pop from the TAP", 64'(pop_count - pops_before), 1);
    apb_expect("FIFO_POP 1 over APB", 1'b0, AddrFifoPop, '0, 1'b0, entry_of(1).groups);
    check_eq("one pop from APB", 64'(pop_count - pops_before), 2);
    tap_expect("FIFO_POP write refused", 1'b1, AddrFifoPop, '0, 1'b1, 0);
    tap_expect("FIFO_POP 2 over the TAP", 1'b0, AddrFifoPop, '0, 1'b0, entry_of(2).groups);
    tap_expect("FIFO_HEAD empty", 1'b0, AddrFifoHead, '0, 1'b0, 0);
    tap_expect("FIFO_POP empty", 1'b0, AddrFifoPop, '0, 1'b0, 0);
    apb_expect("FIFO_POP empty over APB", 1'b0, AddrFifoPop, '0, 1'b0, 0);
    check_eq("pops", 64'(pop_count - pops_before), 3);

    // Only the owner pops, and the other side's read is refused
    for (int unsigned n = 3; n < 5; n++) fifo.push_back(entry_of(n));
    apb_expect("APB MODE write takes ownership", 1'b1, AddrMode, '0, 1'b0, 0);
    tap_expect("TAP FIFO_POP while APB owns", 1'b0, AddrFifoPop, '0, 1'b1, 0);
    check_eq("no pop from the refused TAP read", 64'(pop_count - pops_before), 3);
    apb_expect("APB FIFO_POP as owner", 1'b0, AddrFifoPop, '0, 1'b0, entry_of(3).groups);
    apb_expect("APB RELEASE", 1'b1, AddrCtrl, CtrlRelease, 1'b0, 0);
    tap_expect("TAP MODE write takes ownership", 1'b1, AddrMode, '0, 1'b0, 0);
    apb_expect("APB FIFO_POP while the TAP owns", 1'b0, AddrFifoPop, '0, 1'b1, 0);
    check_eq("no pop from the refused APB read", 64'(pop_count - pops_before), 4);
    tap_expect("TAP FIFO_POP as owner", 1'b0, AddrFifoPop, '0, 1'b0, entry_of(4).groups);
    check_eq("pops by the owners", 64'(pop_count - pops_before), 5);
    tap_expect("TAP RELEASE", 1'b1, AddrCtrl, CtrlRelease, 1'b0, 0);
  endtask

  // Every speed of access completes by the Capture-DR after two idle cycles
  // at 40 MHz, and an update while busy is dropped with OVERRUN
  task automatic case_overrun();
    access_status_t        status;
    bit                    error;
    logic           [31:0] rdata;

    // clk stopped, so the first access cannot complete
    tap_scan(1'b0, AddrVersion, '0, 1, status);
    @(negedge clk);
    clk_run = 1'b0;
    tap_scan(1'b1, AddrDroop, 32'h0200_0011, 2, status);
    tap_scan(1'b1, AddrDroop, 32'h0300_0022, 2, status);
    check_eq("busy while clk stopped", 64'(status.busy), 1);
    check_eq("no overrun yet", 64'(status.overrun), 0);
    tap_scan(1'b0, AddrId, '0, 2, status);
    check_eq("overrun reported", 64'(status.overrun), 1);
    check_eq("still busy", 64'(status.busy), 1);
    clk_run = 1'b1;
    idle(4);
    tap_scan(1'b0, AddrId, '0, 1, status);
    check_eq("first write answered, overrun of the last update", 64'(status), 64'h4_0000_0000);
    tap_scan(1'b0, AddrId, '0, 1, status);
    check_eq("overrun cleared by the capture", 64'(status), 64'(IdValue));
    apb(1'b0, AddrDroop, '0, error, rdata);
    check_eq("first write applied, later ones dropped", 64'(rdata), 32'h0200_0011);
    expect_owner("after the overrun case", 2);
    tap_expect("TAP RELEASE", 1'b1, AddrCtrl, CtrlRelease, 1'b0, 0);
  endtask

  // The tester holds tap_tms low, then high, on the two edges after trst_n. The
  // TAP stays in Test-Logic-Reset for both and selects IDCODE.
  task automatic case_reset_hold();
    logic [63:0] captured;
    tms_step(1'b0);
    tms_step(1'b1);
    if (jtag_state != J_RESET) report_error("model left Test-Logic-Reset in the hold");
    tms_step(1'b0);
    shift_dr(32, 64'h0, captured);
    check_eq("IDCODE after the reset hold", captured[31:0], 64'(IdcodeValue));
  endtask

  // Poll rule: an update whose own Capture-DR showed BUSY 1 starts nothing and
  // sets OVERRUN, even when the access in flight completes before the update
  task automatic case_poll_rule();
    access_status_t        status;
    bit                    error;
    logic           [31:0] rdata;
    @(negedge clk);
    clk_run = 1'b0;
    tap_scan(1'b1, AddrDroop, 32'h0400_0033, 2, status);
    fork
      begin
        #(10 * 2 * tck_half);
        clk_run = 1'b1;
      end
    join_none
    tap_scan(1'b1, AddrDroop, 32'h0500_0044, 2, status);
    check_eq("BUSY in the capture of the second scan", 64'(status.busy), 1);
    tap_scan(1'b0, AddrId, '0, 1, status);
    check_eq("first write answered, second update dropped", 64'(status), 64'h4_0000_0000);
    apb(1'b0, AddrDroop, '0, error, rdata);
    check_eq("DROOP keeps the first write", 64'(rdata), 32'h0400_0033);
    tap_expect("TAP RELEASE", 1'b1, AddrCtrl, CtrlRelease, 1'b0, 0);
  endtask

  // A REG_ACCESS scan that stops in Update-DR after its falling edge
  task automatic scan_to_update(input logic [44:0] request);
    bit tdo;
    tms_step(1'b1);
    tms_step(1'b0);
    tms_step(1'b0);
    for (int unsigned i = 0; i < 45; i++) tck_cycle(i == 44, request[i], tdo);
    tms_step(1'b1);
    if (jtag_state != J_UPDATE_DR) report_error("model not in Update-DR");
  endtask

  // Update-DR acts on its falling edge. With tck stopped low after it, a write
  // is applied, and a START met by rst_n is answered with ERROR and never runs.
  task automatic case_update_stop();
    access_status_t        status;
    bit                    error;
    logic           [31:0] rdata;
    int unsigned           starts;
    logic           [31:0] owner;
    scan_to_update({1'b1, AddrDroop, 32'h0600_0055});
    #(1_000_000);
    apb(1'b0, AddrDroop, '0, error, rdata);
    check_eq("write with tck stopped in Update-DR", 64'(rdata), 32'h0600_0055);
    idle(1);
    tap_scan(1'b0, AddrId, '0, 1, status);
    check_eq("answer of the stopped write", 64'(status), 0);

    scan_to_update({1'b1, AddrCtrl, CtrlStart});
    #($urandom_range(0, 40_000));
    rst_n = 1'b0;
    #($urandom_range(5_000, 30_000));
    rst_n  = 1'b1;
    starts = start_count;
    #(1_000_000);
    check_eq("no START after rst_n", 64'(start_count - starts), 0);
    idle(1);
    tap_scan(1'b0, AddrId, '0, 1, status);
    check_eq("START met by rst_n, BUSY", 64'(status.busy), 0);
    check_eq("START met by rst_n, ERROR", 64'(status.error), 1);
    check_eq("START met by rst_n, RDATA", 64'(status.rdata), 0);
    apb(1'b0, AddrStatus, '0, error, owner);
    check_eq("owner after rst_n", 64'(status_owner(owner)), 0);
    check_eq("no run after rst_n", 64'(owner[2]), 0);
  endtask

  // A request held when rst_n releases is answered with ERROR and dropped
  task automatic case_rst_n_held();
    access_status_t        status;
    bit                    error;
    logic           [31:0] rdata;
    @(negedge clk);
    rst_n = 1'b0;
    tap_scan(1'b1, AddrRun, 32'h0030_0305, 2, status);
    tap_scan(1'b0, AddrId, '0, 2, status);
    check_eq("held request busy", 64'(status.busy), 1);
    #($urandom_range(1, 20_000));
    rst_n = 1'b1;
    idle(3);
    tap_scan(1'b0, AddrVersion, '0, 1, status);
    check_eq("held request BUSY", 64'(status.busy), 0);
    check_eq("held request ERROR", 64'(status.error), 1);
    check_eq("held request RDATA", 64'(status.rdata), 0);
    check_eq("held request OVERRUN", 64'(status.overrun), 1);
    apb(1'b0, AddrRun, '0, error, rdata);
    check_eq("held write not executed", 64'(rdata), 64'(RunReset));
    expect_owner("after the held write", 0);

    // An access in the first cycles after rst_n is served
    tap_scan(1'b0, AddrId, '0, 1, status);
    check_eq("access after rst_n", 64'(status), 64'(VersionValue));
  endtask

  // The guard's own lock, with the sequencer idle and the log clear, refuses
  // every configuration write, START and RELEASE from either side and leaves
  // the configuration alone. LOG_CLEAR and ABORT are still taken, and
  // STATUS.RUN_ACTIVE reads 1.
  task automatic case_guard_lock();
    logic        [11:0] config_addr [10];
    logic        [31:0] config_value[10];
    int unsigned        starts;
    int unsigned        clears;
    int unsigned        aborts;
    config_addr = '{
        AddrMode,
        AddrRun,
        AddrCapture,
        AddrDroop,
        AddrWdogQch,
        AddrWdogOtp,
        AddrWdogReset,
        AddrWdogProgress,
        AddrTpEnable,
        AddrMfgCount
    };
    config_value = '{
        32'h0000_0011,
        32'h0020_0301,
        32'h0000_0025,
        32'h0100_0010,
        32'd100,
        32'd200,
        32'd300,
        32'd400,
        32'h0000_C33C,
        32'd5
    };
    starts = start_count;
    clears = clear_count;
    aborts = abort_count;

    // TAP owns the block
    tap_expect("TAP MODE write before the lock", 1'b1, AddrMode, 32'h0000_0004, 1'b0, 0);
    expect_owner("before the guard lock", 2);
    guard_lock = 1'b1;
    repeat (2) @(posedge clk);
    foreach (config_addr[i]) begin
      tap_expect($sformatf("TAP write 0x%03x under the guard lock", config_addr[i]), 1'b1,
                 config_addr[i], config_value[i], 1'b1, 0);
    end
    tap_expect("TAP MFG mask under the guard lock", 1'b1, AddrMfgMask3, 32'h1234_5678, 1'b1, 0);
    tap_expect("TAP MFG SEL under the guard lock", 1'b1, AddrMfgSel2, 32'h0000_1001, 1'b1, 0);
    tap_expect("TAP START under the guard lock", 1'b1, AddrCtrl, CtrlStart, 1'b1, 0);
    tap_expect("TAP RELEASE under the guard lock", 1'b1, AddrCtrl, CtrlRelease, 1'b1, 0);
    tap_expect("TAP STATUS under the guard lock", 1'b0, AddrStatus, '0, 1'b0, 32'h6);
    tap_expect("TAP LOG_CLEAR under the guard lock", 1'b1, AddrCtrl, CtrlLogClear, 1'b0, 0);
    tap_expect("TAP ABORT under the guard lock", 1'b1, AddrCtrl, CtrlAbort, 1'b0, 0);
    apb_expect("APB RELEASE under the guard lock", 1'b1, AddrCtrl, CtrlRelease, 1'b1, 0);
    apb_expect("APB START under the guard lock", 1'b1, AddrCtrl, CtrlStart, 1'b1, 0);
    apb_expect("APB STATUS under the guard lock", 1'b0, AddrStatus, '0, 1'b0, 32'h6);
    check_eq("no START under the guard lock", 64'(start_count - starts), 0);
    check_eq("LOG_CLEAR under the guard lock", 64'(clear_count - clears), 1);
    check_eq("ABORT under the guard lock", 64'(abort_count - aborts), 1);
    tap_expect("TAP MODE kept", 1'b0, AddrMode, '0, 1'b0, 32'h0000_0004);
    tap_expect("TAP RUN kept", 1'b0, AddrRun, '0, 1'b0, RunReset);
    tap_expect("TAP TP_ENABLE kept", 1'b0, AddrTpEnable, '0, 1'b0, 0);
    tap_expect("TAP MFG mask kept", 1'b0, AddrMfgMask3, '0, 1'b0, 0);
    check_eq("configuration outputs kept", 64'(access_unit_cfg.len.shift_len), 200);
    guard_lock = 1'b0;
    repeat (2) @(posedge clk);
    tap_expect("TAP STATUS after the guard lock", 1'b0, AddrStatus, '0, 1'b0, 32'h2);
    tap_expect("TAP TP_ENABLE after the guard lock", 1'b1, AddrTpEnable, 32'h0000_C33C, 1'b0, 0);
    tap_expect("TAP TP_ENABLE read", 1'b0, AddrTpEnable, '0, 1'b0, 32'h0000_C33C);
    tap_expect("TAP RELEASE after the guard lock", 1'b1, AddrCtrl, CtrlRelease, 1'b0, 0);

    // APB owns the block
    apb_expect("APB MODE write before the lock", 1'b1, AddrMode, 32'h0000_0002, 1'b0, 0);
    guard_lock = 1'b1;
    repeat (2) @(posedge clk);
    foreach (config_addr[i]) begin
      apb_expect($sformatf("APB write 0x%03x under the guard lock", config_addr[i]), 1'b1,
                 config_addr[i], config_value[i], 1'b1, 0);
    end
    apb_expect("APB START under the guard lock", 1'b1, AddrCtrl, CtrlStart, 1'b1, 0);
    apb_expect("APB RELEASE under the guard lock", 1'b1, AddrCtrl, CtrlRelease, 1'b1, 0);
    apb_expect("APB LOG_CLEAR under the guard lock", 1'b1, AddrCtrl, CtrlLogClear, 1'b0, 0);
    apb_expect("APB STATUS under the guard lock", 1'b0, AddrStatus, '0, 1'b0, 32'h5);
    apb_expect("APB MODE kept", 1'b0, AddrMode, '0, 1'b0, 32'h0000_0002);
    check_eq("no START under the guard lock", 64'(start_count - starts), 0);
    guard_lock = 1'b0;
    repeat (2) @(posedge clk);
    apb_expect("APB RELEASE after the guard lock", 1'b1, AddrCtrl, CtrlRelease, 1'b0, 0);
    expect_owner("after the guard lock", 0);
  endtask

  // RESULT and CLASS show the log's codes. ERROR is held throughout, so
  // STATUS.START_BLOCKED and the START refusal hold for every code, 0 included
  task automatic case_result_codes();
    result_e           codes  [8];
    logic        [4:0] words  [8];
    int unsigned       starts;
    codes = '{
        RESULT_NONE,
        RESULT_FAIL,
        RESULT_BIST_FAULT,
        RESULT_ABORTED,
        RESULT_RUNNING,
        RESULT_COMPLETE,
        RESULT_INTERMITTENT,
        RESULT_PASS
    };
    // Expected RESULT words with ERROR set, from the code table
    words = '{5'h10, 5'h11, 5'h12, 5'h14, 5'h17, 5'h1B, 5'h1D, 5'h1E};
    starts = start_count;
    log_held = 1'b1;
    log_held_error = 1'b1;
    for (int n = 0; n < 16; n++) begin
      log_class[n] = codes[n%8];
    end
    log_class[8]  = RESULT_PASS;
    log_class[15] = RESULT_INTERMITTENT;
    foreach (codes[i]) begin
      result = codes[i];
      repeat (2) @(posedge clk);
      tap_expect($sformatf("TAP RESULT code %0d", i), 1'b0, AddrResult, '0, 1'b0, 32'(words[i]));
      apb_expect($sformatf("APB RESULT code %0d", i), 1'b0, AddrResult, '0, 1'b0, 32'(words[i]));
      tap_expect($sformatf("TAP STATUS code %0d", i), 1'b0, AddrStatus, '0, 1'b0,
                 (i == 4) ? 32'h0003_0004 : 32'h0003_0000);
      tap_expect($sformatf("TAP START with code %0d", i), 1'b1, AddrCtrl, CtrlStart, 1'b1, 0);
      apb_expect($sformatf("APB START with code %0d", i), 1'b1, AddrCtrl, CtrlStart, 1'b1, 0);
    end
    // Intervals 0 to 7 hold none, fail, BIST fault, aborted, running,
    // complete, intermittent and pass, intervals 8 to 15 the same with pass
    // in 8 and intermittent in 15
    tap_expect("TAP CLASS_LO", 1'b0, AddrClassLo, '0, 1'b0, 32'hEDB7_4210);
    tap_expect("TAP CLASS_HI", 1'b0, AddrClassHi, '0, 1'b0, 32'hDDB7_421E);
    apb_expect("APB CLASS_LO", 1'b0, AddrClassLo, '0, 1'b0, 32'hEDB7_4210);
    apb_expect("APB CLASS_HI", 1'b0, AddrClassHi, '0, 1'b0, 32'hDDB7_421E);
    check_eq("no START with a code logged", 64'(start_count - starts), 0);
    log_held = 1'b0;
    result   = RESULT_NONE;
    repeat (2) @(posedge clk);
    tap_expect("TAP RESULT cleared", 1'b0, AddrResult, '0, 1'b0, 0);
    tap_expect("TAP CLASS_LO cleared", 1'b0, AddrClassLo, '0, 1'b0, 0);
    expect_owner("after the code reads", 0);
  endtask

  // trst_n alone clears the TAP side, an access in flight runs once or not at all
  task automatic case_trst_mid_access(input int unsigned delay);
    logic           [ 4:0] ir;
    logic           [63:0] captured;
    access_status_t        status;
    bit                    error;
    logic           [31:0] mode;
    logic           [31:0] owner;
    shift_ir(InstrRegAccess, ir);
    shift_dr(45, 64'({1'b1, AddrMode, 32'h0000_0002}), captured);
    #(delay);
    trst_pulse($urandom_range(1, 40_000));
    idle(1);
    shift_dr(32, 64'h0, captured);
    check_eq("IDCODE after trst_n", captured[31:0], 64'(IdcodeValue));
    shift_ir(InstrRegAccess, ir);
    tap_scan(1'b0, AddrMode, '0, 1, status);
    check_eq("REG_ACCESS status after trst_n", 64'(status), 0);
    tap_scan(1'b0, AddrId, '0, 1, status);
    apb(1'b0, AddrMode, '0, error, mode);
    apb(1'b0, AddrStatus, '0, error, owner);
    if (mode == 32'h2) begin
      check_eq("owner when the cut write ran", 64'(status_owner(owner)), 2);
    end else begin
      check_eq("MODE when the cut write did not run", 64'(mode), 0);
      check_eq("owner when the cut write did not run", 64'(status_owner(owner)), 0);
    end
    check_eq("access after trst_n", 64'(status), 64'(mode));
    if (status_owner(owner) == 2) begin
      tap_expect("TAP RELEASE", 1'b1, AddrCtrl, CtrlRelease, 1'b0, 0);
    end
  endtask

  // trst_n at rest changes nothing in the register file
  task automatic case_trst_at_rest();
    logic        [ 4:0] ir;
    bit                 error;
    logic        [31:0] rdata;
    int unsigned        starts;
    starts = start_count;
    trst_pulse($urandom_range(1, 40_000));
    idle(2);
    apb(1'b0, AddrStatus, '0, error, rdata);
    check_eq("owner after trst_n at rest", 64'(status_owner(rdata)), 0);
    check_eq("no start from trst_n", 64'(start_count - starts), 0);
    shift_ir(InstrRegAccess, ir);
  endtask

  initial begin
    logic [4:0] ir;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_tap seed %0d", seed);

    // Power-on, an access in the first tck cycle after trst_n. The resets
    // start high so that their falling edges reach the flops.
    #(1);
    rst_n  = 1'b0;
    trst_n = 1'b0;
    #(20_000);
    rst_n = 1'b1;
    #(5_000);
    trst_release();
    case_reset_hold();
    case_identification();
    case_paused_access();
    case_tap_owner();
    case_apb_owner();
    case_mfg();
    case_fifo();
    case_overrun();
    case_poll_rule();
    case_update_stop();
    case_rst_n_held();
    case_guard_lock();
    case_result_codes();
    for (int unsigned trial = 0; trial < 12; trial++) begin
      case_trst_mid_access($urandom_range(0, 8) * 2 * tck_half + $urandom_range(0, 2 * tck_half));
    end
    case_trst_at_rest();

    // Faster and slower tck
    tck_half = 2_000;
    case_identification();
    case_fifo();
    tck_half = 60_000;
    shift_ir(InstrIdcode, ir);
    case_identification();
    case_apb_owner();

    $display("tck cycles %0d, starts %0d, aborts %0d, pops %0d", tck_cycles, start_count,
             abort_count, pop_count);
    if (error_count != 0) begin
      $display("FAIL: %0d errors", error_count);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
