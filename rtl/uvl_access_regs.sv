// Register file shared by the APB and TAP requesters
//
// One request is served per cycle, against the registered state, so every
// answer comes from one pass of the refusal rules. APB has no wait states and
// always takes the cycle. A TAP request that meets an APB request waits one
// cycle, in which APB cannot present another one, and is then served against
// the state that APB left. Ownership, the run lock and the refusal rules are
// applied here, and accepted commands leave as registered one-cycle pulses.
module uvl_access_regs
  import uvl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB requester
    input  logic                  apb_req_valid,
    input  logic                  apb_req_write,
    input  logic [APB_ADDR_W-1:0] apb_req_addr,
    input  logic [APB_DATA_W-1:0] apb_req_wdata,
    output logic                  apb_rsp_error,
    output logic [APB_DATA_W-1:0] apb_rsp_rdata,

    // TAP requester, one-cycle request with its fields held until the answer
    input  logic                  tap_req_valid,
    input  logic                  tap_req_write,
    input  logic [APB_ADDR_W-1:0] tap_req_addr,
    input  logic [APB_DATA_W-1:0] tap_req_wdata,
    output logic                  tap_rsp_valid,
    output logic                  tap_rsp_error,
    output logic [APB_DATA_W-1:0] tap_rsp_rdata,

    // Read views
    input status_t        seq_access_status,
    input log_t           guard_access_log,
    // Only the count and HEADER_OK are shown
    /* verilator lint_off UNUSEDSIGNAL */
    input store_guard_t   store_access_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input diag_access_t   diag_access_status,
    input stream_status_t store_access_stream,

    // Configuration and commands
    output cfg_t                          access_unit_cfg,
    output cfg_len_t                      access_guard_cfg_inv,
    output cmd_t                          access_unit_cmd,
    output logic          [TP_GROUPS-1:0] access_unit_tp,
    output access_xmask_t                 access_xmask_mfg,
    output access_diag_t                  access_diag_pop
);

  localparam int unsigned WordAddrW = APB_ADDR_W - 2;
  localparam logic [SHIFT_LEN_W-1:0] ShiftLenMax = SHIFT_LEN_W'(CHAIN_LEN_MAX);
  localparam logic [2:0] StaggerRefused = 3'd7;
  localparam int unsigned ClassHalf = NUM_INTERVALS_MAX / 2;
  localparam int unsigned MaskWords = NUM_CHAINS / APB_DATA_W;
  localparam int unsigned OverrideWordStride = REG_MFG_OVR_STRIDE / 4;
  localparam int unsigned OverrideWords = MFG_OVERRIDES * OverrideWordStride;
  localparam int unsigned FieldW = $clog2(OverrideWordStride);
  localparam int unsigned EntryW = $clog2(MFG_OVERRIDES);
  localparam int unsigned MaskWordW = $clog2(MaskWords);
  localparam int unsigned SelectField = REG_MFG_OVR_SEL / 4;
  localparam int unsigned LowField = REG_MFG_OVR_LO / 4;
  localparam int unsigned HighField = REG_MFG_OVR_HI / 4;
  localparam logic [MFG_OVR_COUNT_W-1:0] OverrideCountMax = MFG_OVR_COUNT_W'(MFG_OVERRIDES);

  // Byte address bits [1:0] are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WordAddrW-1:0] word_of(input logic [APB_ADDR_W-1:0] addr);
    return addr[APB_ADDR_W-1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Word addresses
  localparam logic [WordAddrW-1:0] WordId = word_of(REG_ID);
  localparam logic [WordAddrW-1:0] WordVersion = word_of(REG_VERSION);
  localparam logic [WordAddrW-1:0] WordCtrl = word_of(REG_CTRL);
  localparam logic [WordAddrW-1:0] WordStatus = word_of(REG_STATUS);
  localparam logic [WordAddrW-1:0] WordMode = word_of(REG_MODE);
  localparam logic [WordAddrW-1:0] WordRun = word_of(REG_RUN);
  localparam logic [WordAddrW-1:0] WordCapture = word_of(REG_CAPTURE);
  localparam logic [WordAddrW-1:0] WordDroop = word_of(REG_DROOP);
  localparam logic [WordAddrW-1:0] WordWdogQch = word_of(REG_WDOG_QCH);
  localparam logic [WordAddrW-1:0] WordWdogOtp = word_of(REG_WDOG_OTP);
  localparam logic [WordAddrW-1:0] WordWdogReset = word_of(REG_WDOG_RESET);
  localparam logic [WordAddrW-1:0] WordWdogProgress = word_of(REG_WDOG_PROGRESS);
  localparam logic [WordAddrW-1:0] WordTpEnable = word_of(REG_TP_ENABLE);
  localparam logic [WordAddrW-1:0] WordResult = word_of(REG_RESULT);
  localparam logic [WordAddrW-1:0] WordCause = word_of(REG_CAUSE);
  localparam logic [WordAddrW-1:0] WordClassLo = word_of(REG_CLASS_LO);
  localparam logic [WordAddrW-1:0] WordClassHi = word_of(REG_CLASS_HI);
  localparam logic [WordAddrW-1:0] WordRetries = word_of(REG_RETRIES);
  localparam logic [WordAddrW-1:0] WordSigLo = word_of(REG_SIG_LO);
  localparam logic [WordAddrW-1:0] WordSigHi = word_of(REG_SIG_HI);
  localparam logic [WordAddrW-1:0] WordOtpStatus = word_of(REG_OTP_STATUS);
  localparam logic [WordAddrW-1:0] WordDiagRun = word_of(REG_DIAG_RUN);
  localparam logic [WordAddrW-1:0] WordDiagClean = word_of(REG_DIAG_CLEAN);
  localparam logic [WordAddrW-1:0] WordFifoStatus = word_of(REG_FIFO_STATUS);
  localparam logic [WordAddrW-1:0] WordFifoHead = word_of(REG_FIFO_HEAD);
  localparam logic [WordAddrW-1:0] WordFifoPop = word_of(REG_FIFO_POP);
  localparam logic [WordAddrW-1:0] WordTpApplied = word_of(REG_TP_APPLIED);
  localparam logic [WordAddrW-1:0] WordStreamStatus = word_of(REG_STREAM_STATUS);
  localparam logic [WordAddrW-1:0] WordMfgOvrCount = word_of(REG_MFG_OVR_COUNT);
  localparam logic [WordAddrW-1:0] MaskWordFirst = word_of(REG_MFG_MASK_BASE);
  localparam logic [WordAddrW-1:0] OverrideWordFirst = word_of(REG_MFG_OVR_BASE);

  // Register state seen by one request
  typedef struct packed {
    cfg_t                 cfg;
    cfg_len_t             cfg_inv;
    logic [TP_GROUPS-1:0] tp;
    owner_e               owner;
    logic                 run_pending;
  } regs_state_t;

  // Values that a configuration write changes
  typedef struct packed {
    cfg_t                 cfg;
    logic [TP_GROUPS-1:0] tp;
  } settings_t;

  // Read views of the other units
  typedef struct packed {
    status_t        status;
    log_t           log;
    store_guard_t   store;
    diag_access_t   diag;
    stream_status_t stream;
  } views_t;

  function automatic cfg_t cfg_reset_value();
    cfg_t cfg;
    cfg                   = '0;
    cfg.len.mode          = MODE_BIST;
    cfg.len.interval_last = INTERVAL_LAST_RESET;
    cfg.len.pattern_last  = PATTERN_LAST_RESET;
    cfg.len.shift_len     = SHIFT_LEN_RESET;
    cfg.droop_resume      = DROOP_RESUME_RESET;
    cfg.droop_limit       = DROOP_LIMIT_RESET;
    cfg.wdog_qch          = WDOG_QCH_RESET;
    cfg.wdog_otp          = WDOG_OTP_RESET;
    cfg.wdog_reset        = WDOG_RESET_RESET;
    cfg.wdog_progress     = WDOG_PROGRESS_RESET;
    return cfg;
  endfunction

  localparam cfg_t CfgReset = cfg_reset_value();

  // Run in progress
  // The guard settles the result a few cycles after the sequencer ends the
  // run, so the run lasts until the result leaves running. A result that has
  // left running is final, and the guard gives one only after the isolation
  // unit has finished, so a sequencer that still reports its run active then
  // is broken and no longer holds the run.
  function automatic logic run_in_progress;
    input logic run_pending;
    input logic seq_run_active;
    input result_e result;
    return run_pending || (result == RESULT_RUNNING) || (seq_run_active && (result == RESULT_NONE));
  endfunction

  // Run lock
  // The guard's own lock covers the self-check's count after a faulty run's
  // end and its safe state, where the sequencer's report may have dropped.
  // Either view holds the lock, so one broken report cannot open it.
  // Only the result and the guard's lock bits of the log are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic run_locked;
    input logic run_pending;
    input logic seq_run_active;
    input log_t log;
    logic guard_locked;
    guard_locked = log.run_lock || log.safe_hold;
    return run_in_progress(run_pending, seq_run_active, log.result) || guard_locked;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // START needs a clear log
  // The error counts as well as the result, because fail and none differ in
  // one bit, so a stuck result bit alone must not let a START overwrite a fail.
  // Only the result and error bits of the log are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic log_blocks_start(input log_t log);
    return (log.result != RESULT_NONE) || log.error;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Manufacturing mask and override words
  function automatic logic is_mfg_mask(input logic [WordAddrW-1:0] word);
    return (word >= MaskWordFirst) && (word < MaskWordFirst + WordAddrW'(MaskWords));
  endfunction

  function automatic logic is_mfg_override(input logic [WordAddrW-1:0] word);
    logic [WordAddrW-1:0] offset;
    offset = word - OverrideWordFirst;
    return (word >= OverrideWordFirst) && (offset < WordAddrW'(OverrideWords)) &&
        (int'(offset[FieldW-1:0]) <= HighField);
  endfunction

  function automatic logic is_mfg(input logic [WordAddrW-1:0] word);
    return is_mfg_mask(word) || is_mfg_override(word) || (word == WordMfgOvrCount);
  endfunction

  // Read view of the manufacturing registers
  function automatic logic [APB_DATA_W-1:0] read_mfg;
    input access_xmask_t mfg;
    input logic [WordAddrW-1:0] word;
    logic               [   APB_DATA_W-1:0] data;
    logic               [    MaskWordW-1:0] mask_index;
    logic               [FieldW+EntryW-1:0] offset;
    mfg_override_t                          entry;
    reg_mfg_ovr_sel_t                       select_reg;
    reg_mfg_ovr_count_t                     count_reg;
    data       = '0;
    mask_index = MaskWordW'(word - MaskWordFirst);
    offset     = (FieldW + EntryW)'(word - OverrideWordFirst);
    entry      = mfg.overrides[offset[FieldW+:EntryW]];
    if (is_mfg_mask(word)) begin
      data = mfg.mask[APB_DATA_W*mask_index+:APB_DATA_W];
    end else if (is_mfg_override(word)) begin
      unique case (int'(offset[FieldW-1:0]))
        SelectField: begin
          select_reg         = '0;
          select_reg.pattern = entry.pattern;
          select_reg.group   = entry.group;
          data               = select_reg;
        end
        LowField: data = entry.word[APB_DATA_W-1:0];
        default:  data = entry.word[CHAIN_GROUP_W-1:APB_DATA_W];
      endcase
    end else if (word == WordMfgOvrCount) begin
      count_reg       = '0;
      count_reg.count = mfg.override_count;
      data            = count_reg;
    end
    return data;
  endfunction

  // Manufacturing register write, applied to a base that an ownership take
  // has already returned to its reset value
  function automatic access_xmask_t write_mfg;
    input access_xmask_t mfg_in;
    input logic [WordAddrW-1:0] word;
    input logic [APB_DATA_W-1:0] wdata;
    access_xmask_t                          mfg;
    logic               [    MaskWordW-1:0] mask_index;
    logic               [FieldW+EntryW-1:0] offset;
    logic               [       EntryW-1:0] entry;
    /* verilator lint_off UNUSEDSIGNAL */
    reg_mfg_ovr_sel_t                       select_reg;
    reg_mfg_ovr_count_t                     count_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    mfg        = mfg_in;
    mask_index = MaskWordW'(word - MaskWordFirst);
    offset     = (FieldW + EntryW)'(word - OverrideWordFirst);
    entry      = offset[FieldW+:EntryW];
    select_reg = wdata;
    count_reg  = wdata;
    if (is_mfg_mask(word)) begin
      mfg.mask[APB_DATA_W*mask_index+:APB_DATA_W] = wdata;
    end else if (is_mfg_override(word)) begin
      unique case (int'(offset[FieldW-1:0]))
        SelectField: begin
          mfg.overrides[entry].pattern = select_reg.pattern;
          mfg.overrides[entry].group   = select_reg.group;
        end
        LowField: mfg.overrides[entry].word[APB_DATA_W-1:0] = wdata;
        default:  mfg.overrides[entry].word[CHAIN_GROUP_W-1:APB_DATA_W] = wdata;
      endcase
    end else if (word == WordMfgOvrCount) begin
      mfg.override_count = count_reg.count;
    end
    return mfg;
  endfunction

  // Read view of one register
  // The complemented copy is not shown
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [APB_DATA_W-1:0] read_view;
    input regs_state_t state;
    input access_xmask_t mfg;
    input views_t views;
    input logic [WordAddrW-1:0] word;
    logic               [APB_DATA_W-1:0] data;
    reg_status_t                         status_reg;
    reg_mode_t                           mode_reg;
    reg_run_t                            run_reg;
    reg_capture_t                        capture_reg;
    reg_droop_t                          droop_reg;
    reg_wdog_t                           wdog_reg;
    reg_tp_t                             tp_reg;
    reg_result_t                         result_reg;
    reg_class_t                          class_reg;
    reg_retries_t                        retries_reg;
    reg_otp_status_t                     otp_status_reg;
    reg_diag_run_t                       diag_run_reg;
    reg_diag_clean_t                     diag_clean_reg;
    reg_fifo_status_t                    fifo_status_reg;
    reg_fifo_head_t                      fifo_head_reg;
    reg_stream_status_t                  stream_status_reg;

    status_reg                 = '0;
    status_reg.owner           = state.owner;
    status_reg.run_active      = run_locked(state.run_pending, views.status.run_active, views.log);
    status_reg.isolated        = views.status.isol_busy | views.log.safe_hold;
    status_reg.interval        = views.status.interval;
    status_reg.pattern         = views.status.pattern;
    status_reg.error           = views.log.error;
    status_reg.start_blocked   = log_blocks_start(views.log);

    mode_reg                   = '0;
    mode_reg.mode              = state.cfg.len.mode;
    mode_reg.diag_enable       = state.cfg.diag_enable;
    mode_reg.stop_on_fail      = state.cfg.stop_on_fail;
    mode_reg.retry_limit       = state.cfg.retry_limit;

    run_reg                    = '0;
    run_reg.interval_last      = state.cfg.len.interval_last;
    run_reg.pattern_last       = state.cfg.len.pattern_last;
    run_reg.shift_len          = state.cfg.len.shift_len;

    capture_reg                = '0;
    capture_reg.pulses_a_m1    = state.cfg.capture.pulses_a_m1;
    capture_reg.pulses_b_m1    = state.cfg.capture.pulses_b_m1;
    capture_reg.b_first        = state.cfg.capture.b_first;
    capture_reg.stagger        = state.cfg.capture.stagger;

    droop_reg                  = '0;
    droop_reg.resume           = state.cfg.droop_resume;
    droop_reg.limit            = state.cfg.droop_limit;

    result_reg                 = '0;
    result_reg.result          = views.log.result;
    result_reg.error           = views.log.error;

    class_reg                  = '0;
    retries_reg.interval       = views.log.interval_retries;

    stream_status_reg          = '0;
    stream_status_reg.words    = views.stream.words;
    stream_status_reg.interval = views.stream.interval;
    stream_status_reg.active   = views.stream.active;

    otp_status_reg             = '0;
    otp_status_reg.corrected   = views.store.corrected_count;
    otp_status_reg.header_ok   = views.store.header_ok;

    diag_run_reg.rerun         = views.diag.rerun;
    diag_run_reg.no_table      = views.diag.no_table;

    diag_clean_reg             = '0;
    diag_clean_reg.clean       = views.diag.clean;

    fifo_status_reg            = '0;
    fifo_status_reg.count      = views.diag.count;
    fifo_status_reg.dropped    = views.diag.dropped;

    fifo_head_reg              = '0;
    fifo_head_reg.valid        = views.diag.head_valid;
    if (views.diag.head_valid) begin
      fifo_head_reg.interval = views.diag.head.interval;
      fifo_head_reg.pattern  = views.diag.head.pattern;
    end

    wdog_reg = '0;
    tp_reg   = '0;
    data     = '0;
    unique case (word)
      WordId:           data = UVL_ID;
      WordVersion:      data = UVL_VERSION;
      WordStatus:       data = status_reg;
      WordMode:         data = mode_reg;
      WordRun:          data = run_reg;
      WordCapture:      data = capture_reg;
      WordDroop:        data = droop_reg;
      WordWdogQch: begin
        wdog_reg.cycles = state.cfg.wdog_qch;
        data            = wdog_reg;
      end
      WordWdogOtp: begin
        wdog_reg.cycles = state.cfg.wdog_otp;
        data            = wdog_reg;
      end
      WordWdogReset: begin
        wdog_reg.cycles = state.cfg.wdog_reset;
        data            = wdog_reg;
      end
      WordWdogProgress: begin
        wdog_reg.cycles = state.cfg.wdog_progress;
        data            = wdog_reg;
      end
      WordTpEnable: begin
        tp_reg.word = state.tp;
        data        = tp_reg;
      end
      WordResult:       data = result_reg;
      WordCause:        data = views.log.cause;
      WordClassLo: begin
        for (int unsigned n = 0; n < ClassHalf; n++) begin
          class_reg.interval[n].code = views.log.interval_class[n];
        end
        data = class_reg;
      end
      WordClassHi: begin
        for (int unsigned n = 0; n < ClassHalf; n++) begin
          class_reg.interval[n].code = views.log.interval_class[n+ClassHalf];
        end
        data = class_reg;
      end
      WordRetries:      data = retries_reg;
      WordSigLo:        data = views.log.signature[APB_DATA_W-1:0];
      WordSigHi:        data = views.log.signature[MISR_W-1:APB_DATA_W];
      WordOtpStatus:    data = otp_status_reg;
      WordStreamStatus: data = stream_status_reg;
      WordDiagRun:      data = diag_run_reg;
      WordDiagClean:    data = diag_clean_reg;
      WordFifoStatus:   data = fifo_status_reg;
      WordFifoHead:     data = fifo_head_reg;
      WordFifoPop:      data = views.diag.head_valid ? views.diag.head.groups : '0;
      WordTpApplied: begin
        tp_reg.word = views.status.tp_applied;
        data        = tp_reg;
      end
      default:          data = read_mfg(mfg, word);
    endcase
    return data;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_mapped(input logic [WordAddrW-1:0] word);
    unique case (word)
      WordId, WordVersion, WordCtrl, WordStatus, WordMode, WordRun, WordCapture, WordDroop,
          WordWdogQch, WordWdogOtp, WordWdogReset, WordWdogProgress, WordTpEnable, WordResult,
          WordCause, WordClassLo, WordClassHi, WordRetries, WordSigLo, WordSigHi, WordOtpStatus,
          WordDiagRun, WordDiagClean, WordFifoStatus, WordFifoHead, WordFifoPop, WordTpApplied,
          WordStreamStatus:
      return 1'b1;
      default: return is_mfg(word);
    endcase
  endfunction

  function automatic logic is_config(input logic [WordAddrW-1:0] word);
    unique case (word)
      WordMode, WordRun, WordCapture, WordDroop, WordWdogQch, WordWdogOtp, WordWdogReset,
          WordWdogProgress, WordTpEnable:
      return 1'b1;
      default: return is_mfg(word);
    endcase
  endfunction

  // Configuration write, with its legality. The manufacturing registers are
  // written by write_mfg.
  function automatic settings_t write_config;
    input settings_t base;
    input logic [WordAddrW-1:0] word;
    input logic [APB_DATA_W-1:0] wdata;
    output logic legal;
    settings_t          state;
    // Reserved bits of a written word are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    reg_mode_t          mode_reg;
    reg_run_t           run_reg;
    reg_capture_t       capture_reg;
    reg_droop_t         droop_reg;
    reg_wdog_t          wdog_reg;
    reg_tp_t            tp_reg;
    reg_mfg_ovr_count_t count_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    state       = base;
    legal       = 1'b1;
    mode_reg    = wdata;
    run_reg     = wdata;
    capture_reg = wdata;
    droop_reg   = wdata;
    wdog_reg    = wdata;
    tp_reg      = wdata;
    count_reg   = wdata;
    unique case (word)
      WordMode: begin
        state.cfg.len.mode     = mode_reg.mode;
        state.cfg.diag_enable  = mode_reg.diag_enable;
        state.cfg.stop_on_fail = mode_reg.stop_on_fail;
        state.cfg.retry_limit  = mode_reg.retry_limit;
      end
      WordRun: begin
        state.cfg.len.interval_last = run_reg.interval_last;
        state.cfg.len.pattern_last = run_reg.pattern_last;
        state.cfg.len.shift_len = run_reg.shift_len;
        legal = (run_reg.shift_len != '0) && (run_reg.shift_len <= ShiftLenMax);
      end
      WordCapture: begin
        state.cfg.capture.pulses_a_m1 = capture_reg.pulses_a_m1;
        state.cfg.capture.pulses_b_m1 = capture_reg.pulses_b_m1;
        state.cfg.capture.b_first     = capture_reg.b_first;
        state.cfg.capture.stagger     = capture_reg.stagger;
        legal                         = capture_reg.stagger != StaggerRefused;
      end
      WordDroop: begin
        state.cfg.droop_resume = droop_reg.resume;
        state.cfg.droop_limit  = droop_reg.limit;
        legal                  = droop_reg.limit != '0;
      end
      WordWdogQch: begin
        state.cfg.wdog_qch = wdog_reg.cycles;
        legal              = wdog_reg.cycles >= WDOG_QCH_MIN;
      end
      WordWdogOtp: begin
        state.cfg.wdog_otp = wdog_reg.cycles;
        legal              = wdog_reg.cycles >= WDOG_OTP_MIN;
      end
      WordWdogReset: begin
        state.cfg.wdog_reset = wdog_reg.cycles;
        legal                = wdog_reg.cycles >= WDOG_RESET_MIN;
      end
      WordWdogProgress: begin
        state.cfg.wdog_progress = wdog_reg.cycles;
        legal                   = wdog_reg.cycles >= WDOG_PROGRESS_MIN;
      end
      WordTpEnable:    state.tp = tp_reg.word;
      WordMfgOvrCount: legal = count_reg.count <= OverrideCountMax;
      default:         legal = is_mfg(word);
    endcase
    return state;
  endfunction

  // State
  cfg_t                           cfg_q;
  cfg_len_t                       cfg_inv_q;
  logic          [ TP_GROUPS-1:0] tp_q;
  owner_e                         owner_q;
  logic                           run_pending_q;
  access_xmask_t                  mfg_q;
  access_xmask_t                  mfg_d;
  regs_state_t                    state_q;
  regs_state_t                    state_served;
  regs_state_t                    state_d;
  cmd_t                           cmd_served;
  cmd_t                           cmd_q;
  logic                           cfg_written;
  logic                           mfg_written;
  logic                           claim;
  logic                           pop;

  // Arbitration
  logic                           tap_wait_q;
  logic                           tap_serve;
  logic                           req_valid;
  requester_e                     req_requester;
  logic                           req_write;
  logic          [APB_ADDR_W-1:0] req_addr;
  logic          [APB_DATA_W-1:0] req_wdata;
  logic                           rsp_error;
  logic          [APB_DATA_W-1:0] rsp_rdata;

  // One pass
  views_t                         views;
  logic          [ WordAddrW-1:0] req_word;
  owner_e                         req_side;
  logic                           run_active;
  logic                           run_clear_locked;
  logic                           req_config;
  logic                           may_own;
  settings_t                      settings_base;
  settings_t                      settings_written;
  logic                           config_legal;
  /* verilator lint_off UNUSEDSIGNAL */
  reg_ctrl_t                      ctrl_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign state_q.cfg         = cfg_q;
  assign state_q.cfg_inv     = cfg_inv_q;
  assign state_q.tp          = tp_q;
  assign state_q.owner       = owner_q;
  assign state_q.run_pending = run_pending_q;

  // APB takes the cycle, a TAP request that meets it waits
  assign tap_serve           = (tap_req_valid || tap_wait_q) && !apb_req_valid;
  assign req_valid           = apb_req_valid || tap_serve;
  assign req_requester       = apb_req_valid ? REQUESTER_APB : REQUESTER_TAP;
  assign req_write           = apb_req_valid ? apb_req_write : tap_req_write;
  assign req_addr            = apb_req_valid ? apb_req_addr : tap_req_addr;
  assign req_wdata           = apb_req_valid ? apb_req_wdata : tap_req_wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_wait_q <= 1'b0;
    end else if (tap_req_valid || tap_wait_q) begin
      tap_wait_q <= apb_req_valid;
    end
  end

  // Request decode
  assign views.status = seq_access_status;
  assign views.log    = guard_access_log;
  assign views.store  = store_access_status;
  assign views.diag   = diag_access_status;
  assign views.stream = store_access_stream;
  assign req_word     = word_of(req_addr);
  assign req_side     = (req_requester == REQUESTER_TAP) ? OWNER_TAP : OWNER_APB;
  assign may_own      = (owner_q == req_side) || (owner_q == OWNER_NONE);
  assign req_config   = is_config(req_word);
  assign ctrl_reg     = req_wdata;

  // Run lock of this request
  // LOG_CLEAR waits only for the run itself. In the guard's own lock the
  // guard clears just the diagnostic part of the log, so the result and the
  // error survive there.
  always_comb begin
    run_active = run_locked(run_pending_q, seq_access_status.run_active, guard_access_log);
    run_clear_locked =
        run_in_progress(run_pending_q, seq_access_status.run_active, guard_access_log.result);
  end

  // A claim returns every configuration register to its reset value before
  // the write itself is applied
  always_comb begin
    settings_base.cfg = cfg_q;
    settings_base.tp  = tp_q;
    if (owner_q == OWNER_NONE) begin
      settings_base.cfg = CfgReset;
      settings_base.tp  = '0;
    end
    settings_written = write_config(settings_base, req_word, req_wdata, config_legal);
  end

  // One request against the registered state, giving the next state and the
  // command. claim is high when the request takes ownership.
  always_comb begin
    state_served = state_q;
    rsp_error    = 1'b0;
    rsp_rdata    = '0;
    cmd_served   = '0;
    cfg_written  = 1'b0;
    claim        = 1'b0;
    pop          = 1'b0;

    if (req_valid && !req_write && (req_word == WordFifoPop) && !may_own) begin
      rsp_error = 1'b1;
    end else if (req_valid && !req_write) begin
      rsp_error = !is_mapped(req_word);
      rsp_rdata = read_view(state_q, mfg_q, views, req_word);
      pop       = (req_word == WordFifoPop) && diag_access_status.head_valid;
    end else if (req_valid && req_config) begin
      if (may_own && !run_active && config_legal) begin
        state_served.cfg     = settings_written.cfg;
        state_served.tp      = settings_written.tp;
        state_served.cfg_inv = ~settings_written.cfg.len;
        state_served.owner   = req_side;
        cfg_written          = 1'b1;
        claim                = owner_q == OWNER_NONE;
      end else begin
        rsp_error = 1'b1;
      end
    end else if (req_valid && (req_word == WordCtrl)) begin
      if ((req_wdata & (req_wdata - 1'b1)) != '0) begin
        rsp_error = 1'b1;
      end else if (ctrl_reg.start) begin
        if (may_own && !run_active && !log_blocks_start(guard_access_log)) begin
          state_served.cfg         = settings_base.cfg;
          state_served.tp          = settings_base.tp;
          state_served.cfg_inv     = ~settings_base.cfg.len;
          state_served.owner       = req_side;
          state_served.run_pending = 1'b1;
          cmd_served.start         = 1'b1;
          cfg_written              = 1'b1;
          claim                    = owner_q == OWNER_NONE;
          cmd_served.requester     = req_requester;
        end else begin
          rsp_error = 1'b1;
        end
      end else if (ctrl_reg.abort) begin
        if ((req_requester == REQUESTER_APB) || (owner_q == OWNER_TAP)) begin
          cmd_served.abort     = run_active;
          cmd_served.requester = req_requester;
        end else begin
          rsp_error = 1'b1;
        end
      end else if (ctrl_reg.release_owner) begin
        if (((req_requester == REQUESTER_APB) || (owner_q == req_side)) && !run_active) begin
          state_served.owner = OWNER_NONE;
        end else begin
          rsp_error = 1'b1;
        end
      end else if (ctrl_reg.log_clear) begin
        if (((req_requester == REQUESTER_APB) || may_own) && !run_clear_locked) begin
          cmd_served.log_clear = 1'b1;
        end else begin
          rsp_error = 1'b1;
        end
      end
    end else if (req_valid) begin
      rsp_error = 1'b1;
    end

    state_d = state_served;
    state_d.run_pending = cmd_served.start ||
        (run_pending_q && !seq_access_status.run_active
         && (guard_access_log.result != RESULT_RUNNING));
  end

  assign apb_rsp_error = rsp_error;
  assign apb_rsp_rdata = rsp_rdata;
  assign tap_rsp_valid = tap_serve;
  assign tap_rsp_error = rsp_error;
  assign tap_rsp_rdata = rsp_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q       <= OWNER_NONE;
      run_pending_q <= 1'b0;
      cmd_q         <= '0;
    end else begin
      owner_q       <= state_d.owner;
      run_pending_q <= state_d.run_pending;
      cmd_q         <= cmd_served;
    end
  end

  // The complemented copy is kept in its own flops so that the guard can
  // compare two separately stored values.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q     <= CfgReset;
      cfg_inv_q <= ~CfgReset.len;
      tp_q      <= '0;
    end else if (cfg_written) begin
      cfg_q     <= state_d.cfg;
      cfg_inv_q <= state_d.cfg_inv;
      tp_q      <= state_d.tp;
    end
  end

  // Manufacturing registers
  assign mfg_written = cfg_written && is_mfg(req_word) && req_write;
  assign mfg_d       = write_mfg(claim ? access_xmask_t'('0) : mfg_q, req_word, req_wdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mfg_q <= '0;
    end else if (claim || mfg_written) begin
      mfg_q <= mfg_written ? mfg_d : '0;
    end
  end

  assign access_unit_cfg      = cfg_q;
  assign access_guard_cfg_inv = cfg_inv_q;
  assign access_unit_cmd      = cmd_q;
  assign access_unit_tp       = tp_q;
  assign access_xmask_mfg     = mfg_q;
  assign access_diag_pop.pop  = pop;

endmodule
