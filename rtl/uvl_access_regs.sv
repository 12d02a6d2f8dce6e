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
    input status_t      seq_access_status,
    input log_t         guard_access_log,
    // Only the count and HEADER_OK are shown
    /* verilator lint_off UNUSEDSIGNAL */
    input store_guard_t store_access_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input diag_access_t diag_access_status,

    // Configuration and commands
    output cfg_t          access_unit_cfg,
    output cfg_len_t      access_guard_cfg_inv,
    output cmd_t          access_unit_cmd,
    output access_xmask_t access_xmask_mfg,
    output access_diag_t  access_diag_pop
);

  localparam int unsigned WordAddrW = APB_ADDR_W - 2;
  localparam int unsigned CtrlStartBit = 0;
  localparam int unsigned CtrlAbortBit = 1;
  localparam int unsigned CtrlReleaseBit = 2;
  localparam int unsigned CtrlLogClearBit = 3;
  localparam logic [SHIFT_LEN_W-1:0] ShiftLenMax = SHIFT_LEN_W'(CHAIN_LEN_MAX);
  localparam logic [2:0] StaggerRefused = 3'd7;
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

  // Register state seen by one request
  typedef struct packed {
    cfg_t     cfg;
    cfg_len_t cfg_inv;
    owner_e   owner;
    logic     run_pending;
  } regs_state_t;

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

  // Run lock
  // The guard settles the result a few cycles after the sequencer ends the
  // run, so the lock holds until the result leaves running. A result that has
  // left running is final, and the guard gives one only after the isolation
  // unit has finished, so a sequencer that still reports its run active then
  // is broken and no longer holds the lock.
  function automatic logic run_locked(input logic run_pending, input logic seq_run_active,
                                      input result_e result);
    return run_pending || (result == RESULT_RUNNING) || (seq_run_active && (result == RESULT_NONE));
  endfunction

  // Byte address bits [1:0] are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WordAddrW-1:0] word_of(input logic [APB_ADDR_W-1:0] addr);
    return addr[APB_ADDR_W-1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [WordAddrW-1:0] MaskWordFirst = word_of(REG_MFG_MASK_BASE);
  localparam logic [WordAddrW-1:0] OverrideWordFirst = word_of(REG_MFG_OVR_BASE);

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
    return is_mfg_mask(word) || is_mfg_override(word) || (word == word_of(REG_MFG_OVR_COUNT));
  endfunction

  // Read view of the manufacturing registers
  function automatic logic [APB_DATA_W-1:0] read_mfg(input access_xmask_t mfg,
                                                     input logic [WordAddrW-1:0] word);
    logic          [   APB_DATA_W-1:0] data;
    logic          [    MaskWordW-1:0] mask_index;
    logic          [FieldW+EntryW-1:0] offset;
    mfg_override_t                     entry;
    data       = '0;
    mask_index = MaskWordW'(word - MaskWordFirst);
    offset     = (FieldW + EntryW)'(word - OverrideWordFirst);
    entry      = mfg.overrides[offset[FieldW+:EntryW]];
    if (is_mfg_mask(word)) begin
      data = mfg.mask[APB_DATA_W*mask_index+:APB_DATA_W];
    end else if (is_mfg_override(word)) begin
      unique case (int'(offset[FieldW-1:0]))
        SelectField: data[RUN_PATTERN_W+GROUP_W-1:0] = {entry.group, entry.pattern};
        LowField:    data = entry.word[APB_DATA_W-1:0];
        default:     data = entry.word[CHAIN_GROUP_W-1:APB_DATA_W];
      endcase
    end else if (word == word_of(REG_MFG_OVR_COUNT)) begin
      data[MFG_OVR_COUNT_W-1:0] = mfg.override_count;
    end
    return data;
  endfunction

  // Manufacturing register write, applied to a base that an ownership take
  // has already returned to its reset value
  function automatic access_xmask_t write_mfg(input access_xmask_t mfg_in,
                                              input logic [WordAddrW-1:0] word,
                                              input logic [APB_DATA_W-1:0] wdata);
    access_xmask_t                     mfg;
    logic          [    MaskWordW-1:0] mask_index;
    logic          [FieldW+EntryW-1:0] offset;
    logic          [       EntryW-1:0] entry;
    mfg        = mfg_in;
    mask_index = MaskWordW'(word - MaskWordFirst);
    offset     = (FieldW + EntryW)'(word - OverrideWordFirst);
    entry      = offset[FieldW+:EntryW];
    if (is_mfg_mask(word)) begin
      mfg.mask[APB_DATA_W*mask_index+:APB_DATA_W] = wdata;
    end else if (is_mfg_override(word)) begin
      unique case (int'(offset[FieldW-1:0]))
        SelectField: begin
          mfg.overrides[entry].pattern = wdata[RUN_PATTERN_W-1:0];
          mfg.overrides[entry].group   = wdata[RUN_PATTERN_W+:GROUP_W];
        end
        LowField: mfg.overrides[entry].word[APB_DATA_W-1:0] = wdata;
        default:  mfg.overrides[entry].word[CHAIN_GROUP_W-1:APB_DATA_W] = wdata;
      endcase
    end else if (word == word_of(REG_MFG_OVR_COUNT)) begin
      mfg.override_count = wdata[MFG_OVR_COUNT_W-1:0];
    end
    return mfg;
  endfunction

  // Read view of one register
  function automatic logic [APB_DATA_W-1:0] read_view(
      input cfg_t cfg, input access_xmask_t mfg, input owner_e owner, input logic run_pending,
      input logic [WordAddrW-1:0] word, input status_t status, input log_t log,
      input logic [15:0] corrected_count, input logic header_ok, input diag_access_t diag);
    logic [APB_DATA_W-1:0] data;
    data = '0;
    unique case (word)
      word_of(REG_ID):            data = UVL_ID;
      word_of(REG_VERSION):       data = UVL_VERSION;
      word_of(
          REG_STATUS
      ): begin
        data[1:0]  = owner;
        data[2]    = run_locked(run_pending, status.run_active, log.result);
        data[3]    = status.isol_busy;
        data[7:4]  = status.interval;
        data[15:8] = status.pattern;
        data[16]   = log.error;
        data[17]   = log.result != RESULT_NONE;
      end
      word_of(
          REG_MODE
      ): begin
        data[0]   = cfg.len.mode;
        data[1]   = cfg.diag_enable;
        data[2]   = cfg.stop_on_fail;
        data[5:4] = cfg.retry_limit;
      end
      word_of(
          REG_RUN
      ): begin
        data[3:0]   = cfg.len.interval_last;
        data[15:8]  = cfg.len.pattern_last;
        data[23:16] = cfg.len.shift_len;
      end
      word_of(
          REG_CAPTURE
      ): begin
        data[1:0] = cfg.capture.pulses_a_m1;
        data[3:2] = cfg.capture.pulses_b_m1;
        data[4]   = cfg.capture.b_first;
        data[7:5] = cfg.capture.stagger;
      end
      word_of(
          REG_DROOP
      ): begin
        data[11:0]  = cfg.droop_resume;
        data[31:16] = cfg.droop_limit;
      end
      word_of(REG_WDOG_QCH):      data[WDOG_W-1:0] = cfg.wdog_qch;
      word_of(REG_WDOG_OTP):      data[WDOG_W-1:0] = cfg.wdog_otp;
      word_of(REG_WDOG_RESET):    data[WDOG_W-1:0] = cfg.wdog_reset;
      word_of(REG_WDOG_PROGRESS): data[WDOG_W-1:0] = cfg.wdog_progress;
      word_of(
          REG_RESULT
      ): begin
        data[2:0] = log.result;
        data[4]   = log.error;
      end
      word_of(REG_CAUSE):         data = log.cause;
      word_of(
          REG_CLASS_LO
      ): begin
        for (int unsigned n = 0; n < NUM_INTERVALS_MAX / 2; n++) begin
          data[4*n+:3] = log.interval_class[n];
        end
      end
      word_of(
          REG_CLASS_HI
      ): begin
        for (int unsigned n = 0; n < NUM_INTERVALS_MAX / 2; n++) begin
          data[4*n+:3] = log.interval_class[n+NUM_INTERVALS_MAX/2];
        end
      end
      word_of(
          REG_RETRIES
      ): begin
        for (int unsigned n = 0; n < NUM_INTERVALS_MAX; n++) begin
          data[RETRY_W*n+:RETRY_W] = log.interval_retries[n];
        end
      end
      word_of(REG_SIG_LO):        data = log.signature[31:0];
      word_of(REG_SIG_HI):        data = log.signature[63:32];
      word_of(
          REG_OTP_STATUS
      ): begin
        data[15:0] = corrected_count;
        data[16]   = header_ok;
      end
      word_of(REG_DIAG_RUN):      data = {diag.no_table, diag.rerun};
      word_of(REG_DIAG_CLEAN):    data[NUM_INTERVALS_MAX-1:0] = diag.clean;
      word_of(
          REG_FIFO_STATUS
      ): begin
        data[FAIL_COUNT_W-1:0] = diag.count;
        data[31:16]            = diag.dropped;
      end
      word_of(
          REG_FIFO_HEAD
      ): begin
        data[0]     = diag.head_valid;
        data[11:8]  = diag.head_valid ? diag.head.interval : '0;
        data[23:16] = diag.head_valid ? diag.head.pattern : '0;
      end
      word_of(REG_FIFO_POP):      data = diag.head_valid ? diag.head.groups : '0;
      default:                    data = read_mfg(mfg, word);
    endcase
    return data;
  endfunction

  function automatic logic is_mapped(input logic [WordAddrW-1:0] word);
    unique case (word)
      word_of(
          REG_ID
      ), word_of(
          REG_VERSION
      ), word_of(
          REG_CTRL
      ), word_of(
          REG_STATUS
      ), word_of(
          REG_MODE
      ), word_of(
          REG_RUN
      ), word_of(
          REG_CAPTURE
      ), word_of(
          REG_DROOP
      ), word_of(
          REG_WDOG_QCH
      ), word_of(
          REG_WDOG_OTP
      ), word_of(
          REG_WDOG_RESET
      ), word_of(
          REG_WDOG_PROGRESS
      ), word_of(
          REG_RESULT
      ), word_of(
          REG_CAUSE
      ), word_of(
          REG_CLASS_LO
      ), word_of(
          REG_CLASS_HI
      ), word_of(
          REG_RETRIES
      ), word_of(
          REG_SIG_LO
      ), word_of(
          REG_SIG_HI
      ), word_of(
          REG_OTP_STATUS
      ), word_of(
          REG_DIAG_RUN
      ), word_of(
          REG_DIAG_CLEAN
      ), word_of(
          REG_FIFO_STATUS
      ), word_of(
          REG_FIFO_HEAD
      ), word_of(
          REG_FIFO_POP
      ):
      return 1'b1;
      default: return is_mfg(word);
    endcase
  endfunction

  function automatic logic is_config(input logic [WordAddrW-1:0] word);
    unique case (word)
      word_of(
          REG_MODE
      ), word_of(
          REG_RUN
      ), word_of(
          REG_CAPTURE
      ), word_of(
          REG_DROOP
      ), word_of(
          REG_WDOG_QCH
      ), word_of(
          REG_WDOG_OTP
      ), word_of(
          REG_WDOG_RESET
      ), word_of(
          REG_WDOG_PROGRESS
      ):
      return 1'b1;
      default: return is_mfg(word);
    endcase
  endfunction

  // Configuration write, with its legality
  function automatic cfg_t write_config(input cfg_t cfg_in, input logic [WordAddrW-1:0] word,
                                        input logic [APB_DATA_W-1:0] wdata, output logic legal);
    cfg_t cfg;
    cfg   = cfg_in;
    legal = 1'b1;
    unique case (word)
      word_of(
          REG_MODE
      ): begin
        cfg.len.mode     = mode_e'(wdata[0]);
        cfg.diag_enable  = wdata[1];
        cfg.stop_on_fail = wdata[2];
        cfg.retry_limit  = wdata[5:4];
      end
      word_of(
          REG_RUN
      ): begin
        cfg.len.interval_last = wdata[3:0];
        cfg.len.pattern_last  = wdata[15:8];
        cfg.len.shift_len     = wdata[23:16];
        legal                 = (wdata[23:16] != '0) && (wdata[23:16] <= ShiftLenMax);
      end
      word_of(
          REG_CAPTURE
      ): begin
        cfg.capture.pulses_a_m1 = wdata[1:0];
        cfg.capture.pulses_b_m1 = wdata[3:2];
        cfg.capture.b_first     = wdata[4];
        cfg.capture.stagger     = wdata[7:5];
        legal                   = wdata[7:5] != StaggerRefused;
      end
      word_of(
          REG_DROOP
      ): begin
        cfg.droop_resume = wdata[11:0];
        cfg.droop_limit  = wdata[31:16];
        legal            = wdata[31:16] != '0;
      end
      word_of(
          REG_WDOG_QCH
      ): begin
        cfg.wdog_qch = wdata[WDOG_W-1:0];
        legal        = wdata[WDOG_W-1:0] != '0;
      end
      word_of(
          REG_WDOG_OTP
      ): begin
        cfg.wdog_otp = wdata[WDOG_W-1:0];
        legal        = wdata[WDOG_W-1:0] != '0;
      end
      word_of(
          REG_WDOG_RESET
      ): begin
        cfg.wdog_reset = wdata[WDOG_W-1:0];
        legal          = wdata[WDOG_W-1:0] != '0;
      end
      word_of(
          REG_WDOG_PROGRESS
      ): begin
        cfg.wdog_progress = wdata[WDOG_W-1:0];
        legal             = wdata[WDOG_W-1:0] != '0;
      end
      word_of(REG_MFG_OVR_COUNT): legal = wdata[MFG_OVR_COUNT_W-1:0] <= OverrideCountMax;
      default:                    legal = is_mfg(word);
    endcase
    return cfg;
  endfunction

  localparam cfg_t CfgReset = cfg_reset_value();

  // One request against the registered state, giving the next state and the
  // command. claim is high when the request takes ownership, which returns
  // every configuration register to its reset value first.
  function automatic void serve(
      input regs_state_t state_in, input requester_e requester, input logic valid,
      input logic write, input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] wdata,
      input status_t status, input log_t log, input logic [15:0] corrected_count,
      input logic header_ok, input access_xmask_t mfg, input diag_access_t diag,
      output regs_state_t state_out, output logic error, output logic [APB_DATA_W-1:0] rdata,
      output cmd_t cmd, output logic cfg_written, output logic claim, output logic pop);
    logic   [WordAddrW-1:0] word;
    owner_e                 self;
    logic                   run_active;
    logic                   may_own;
    logic                   legal;
    cfg_t                   cfg_base;
    cfg_t                   cfg_new;

    word        = word_of(addr);
    self        = (requester == REQUESTER_TAP) ? OWNER_TAP : OWNER_APB;
    run_active  = run_locked(state_in.run_pending, status.run_active, log.result);
    may_own     = (state_in.owner == self) || (state_in.owner == OWNER_NONE);
    cfg_base    = (state_in.owner == OWNER_NONE) ? CfgReset : state_in.cfg;
    cfg_new     = write_config(cfg_base, word, wdata, legal);

    state_out   = state_in;
    error       = 1'b0;
    rdata       = '0;
    cmd         = '0;
    cfg_written = 1'b0;
    claim       = 1'b0;
    pop         = 1'b0;

    if (valid && !write && (word == word_of(REG_FIFO_POP)) && !may_own) begin
      error = 1'b1;
    end else if (valid && !write) begin
      error = !is_mapped(word);
      rdata = read_view(
          state_in.cfg,
          mfg,
          state_in.owner,
          state_in.run_pending,
          word,
          status,
          log,
          corrected_count,
          header_ok,
          diag
      );
      pop = (word == word_of(REG_FIFO_POP)) && diag.head_valid;
    end else if (valid && is_config(word)) begin
      if (may_own && !run_active && legal) begin
        state_out.cfg     = cfg_new;
        state_out.cfg_inv = ~cfg_new.len;
        state_out.owner   = self;
        cfg_written       = 1'b1;
        claim             = state_in.owner == OWNER_NONE;
      end else begin
        error = 1'b1;
      end
    end else if (valid && (word == word_of(REG_CTRL))) begin
      if ((wdata & (wdata - 1'b1)) != '0) begin
        error = 1'b1;
      end else if (wdata[CtrlStartBit]) begin
        if (may_own && !run_active && (log.result == RESULT_NONE)) begin
          state_out.cfg         = cfg_base;
          state_out.cfg_inv     = ~cfg_base.len;
          state_out.owner       = self;
          state_out.run_pending = 1'b1;
          cmd.start             = 1'b1;
          cfg_written           = 1'b1;
          claim                 = state_in.owner == OWNER_NONE;
          cmd.requester         = requester;
        end else begin
          error = 1'b1;
        end
      end else if (wdata[CtrlAbortBit]) begin
        if ((requester == REQUESTER_APB) || (state_in.owner == OWNER_TAP)) begin
          cmd.abort     = run_active;
          cmd.requester = requester;
        end else begin
          error = 1'b1;
        end
      end else if (wdata[CtrlReleaseBit]) begin
        if (((requester == REQUESTER_APB) || (state_in.owner == self)) && !run_active) begin
          state_out.owner = OWNER_NONE;
        end else begin
          error = 1'b1;
        end
      end else if (wdata[CtrlLogClearBit]) begin
        if (((requester == REQUESTER_APB) || may_own) && !run_active) begin
          cmd.log_clear = 1'b1;
        end else begin
          error = 1'b1;
        end
      end
    end else if (valid) begin
      error = 1'b1;
    end
  endfunction

  // State
  cfg_t                           cfg_q;
  cfg_len_t                       cfg_inv_q;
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

  assign state_q.cfg         = cfg_q;
  assign state_q.cfg_inv     = cfg_inv_q;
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

  // One pass
  always_comb begin
    serve(state_q, req_requester, req_valid, req_write, req_addr, req_wdata, seq_access_status,
          guard_access_log, store_access_status.corrected_count, store_access_status.header_ok,
          mfg_q, diag_access_status, state_served, rsp_error, rsp_rdata, cmd_served, cfg_written,
          claim, pop);

    state_d = state_served;
    state_d.run_pending = cmd_served.start ||
        (state_q.run_pending && !seq_access_status.run_active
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
    end else if (cfg_written) begin
      cfg_q     <= state_d.cfg;
      cfg_inv_q <= state_d.cfg_inv;
    end
  end

  // Manufacturing registers
  assign mfg_written = cfg_written && is_mfg(word_of(req_addr)) && req_write;
  assign mfg_d       = write_mfg(claim ? access_xmask_t'('0) : mfg_q, word_of(req_addr), req_wdata);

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
  assign access_xmask_mfg     = mfg_q;
  assign access_diag_pop.pop  = pop;

endmodule
