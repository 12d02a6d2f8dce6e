// Shared widths, bundles, states and constant tables of Uvarovite-LBIST
package uvl_pkg;

  // Partition and datapath sizes
  localparam int unsigned NUM_CHAINS = 512;
  localparam int unsigned CHAIN_LEN_MAX = 200;
  localparam int unsigned SHIFT_LEN_W = 8;
  localparam int unsigned RING_W = 64;
  localparam int unsigned MISR_W = 64;
  localparam int unsigned NUM_CHANNELS = 8;
  localparam int unsigned CHAIN_GROUP_W = 64;
  localparam int unsigned NUM_CHAIN_GROUPS = NUM_CHAINS / CHAIN_GROUP_W;
  localparam int unsigned DIAG_GROUP_W = 16;
  localparam int unsigned NUM_DIAG_GROUPS = NUM_CHAINS / DIAG_GROUP_W;
  localparam int unsigned SLOT_CYCLES = 4;
  localparam int unsigned SLOT_PHASE_W = 2;

  // Run dimensions
  localparam int unsigned NUM_INTERVALS_MAX = 16;
  localparam int unsigned INTERVAL_W = 4;
  localparam int unsigned PATTERNS_MAX = 256;
  localparam int unsigned PATTERN_W = 8;
  localparam int unsigned RETRY_W = 2;
  localparam int unsigned NUM_QPORTS_DEFAULT = 2;
  localparam int unsigned RUN_PATTERN_W = INTERVAL_W + PATTERN_W;
  localparam int unsigned GROUP_W = $clog2(NUM_CHAIN_GROUPS);

  // Test-point groups of the partition, one tp_en bit each
  localparam int unsigned TP_GROUPS = 16;

  // Bus widths
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned OTP_ADDR_W = 16;
  localparam int unsigned OTP_DATA_W = 64;
  localparam int unsigned OTP_CHECK_W = 8;
  localparam int unsigned WDOG_W = 16;
  localparam int unsigned CAUSE_W = 32;

  // Ring generator and MISR characteristic polynomials, low 64 coefficients
  // PRPG: x^64 + x^63 + x^61 + x^60 + 1, MISR: x^64 + x^4 + x^3 + x + 1
  localparam logic [RING_W-1:0] PRPG_POLY = 64'hB000_0000_0000_0001;
  localparam logic [MISR_W-1:0] MISR_POLY = 64'h0000_0000_0000_001B;

  // Decompressor injection: channel c enters ring bits 8c and 8c+4
  localparam int unsigned INJECT_STRIDE = 8;
  localparam int unsigned INJECT_OFFSET = 4;

  // Capture window
  localparam int unsigned SCAN_EN_STAGES_BLOCK = 1;
  localparam int unsigned SCAN_EN_STAGES_PART_MAX = 2;
  localparam int unsigned CAPTURE_OVERHEAD_MAX = 16;
  localparam int unsigned CAPTURE_SPAN_MAX = 15;

  // Manufacturing mode tester framing
  localparam int unsigned SYNC_SLOTS = 8;
  localparam int unsigned WARMUP_SLOTS = 8;
  localparam logic [NUM_CHANNELS-1:0] SYNC_WORD_EVEN = 8'hA5;
  localparam logic [NUM_CHANNELS-1:0] SYNC_WORD_ODD = 8'h5A;
  localparam int unsigned TESTER_OUT_LATENCY_SLOTS = 2;

  // Manufacturing-mode override table in the register file
  localparam int unsigned MFG_OVERRIDES = 8;
  localparam int unsigned MFG_OVR_COUNT_W = 4;

  // Low-toggle group selector: x^8 + x^4 + x^3 + x^2 + 1, seeded with 0x80 | interval
  localparam int unsigned TOGGLE_W = 8;
  localparam logic [TOGGLE_W-1:0] TOGGLE_POLY = 8'h1D;
  localparam logic [TOGGLE_W-1:0] TOGGLE_SEED_BASE = 8'h80;

  // Diagnostics
  localparam int unsigned FAIL_FIFO_DEPTH = 16;
  localparam int unsigned FAIL_COUNT_W = $clog2(FAIL_FIFO_DEPTH + 1);
  localparam int unsigned FAIL_DROP_W = 16;

  // OTP image
  localparam logic [31:0] OTP_MAGIC = 32'h5556_4C42;
  // Version 0x01 images have 12-word records and no top-up word, version
  // 0x02 images 13-word records whose word 12 is the top-up word.
  localparam logic [7:0] OTP_VERSION = 8'h01;
  localparam logic [7:0] OTP_VERSION_TOPUP = 8'h02;
  localparam logic [OTP_ADDR_W-1:0] OTP_HEADER_ADDR = 16'h0000;
  localparam logic [OTP_ADDR_W-1:0] OTP_RECORD_BASE = 16'h0010;
  localparam int unsigned OTP_RECORD_STRIDE_LOG2 = 4;
  localparam int unsigned OTP_RECORD_WORDS = 12;
  localparam int unsigned OTP_RECORD_WORDS_TOPUP = 13;
  localparam int unsigned REC_WORD_CONTROL = 0;
  localparam int unsigned REC_WORD_SEED = 1;
  localparam int unsigned REC_WORD_SIGNATURE = 2;
  localparam int unsigned REC_WORD_MASK = 3;
  localparam int unsigned REC_WORD_TP = 11;
  localparam int unsigned REC_WORD_TOPUP = 12;

  // Deterministic top-up: D in [8:0], C in [19:16], stream address in
  // [47:32] and length in words in [63:48] of record word 12
  localparam int unsigned TOPUP_D_W = 9;
  localparam int unsigned TOPUP_C_W = 4;
  localparam int unsigned TOPUP_LEN_W = 16;
  localparam int unsigned STREAM_BUFFER_WORDS = 4;

  // Identification
  localparam logic [31:0] UVL_ID = 32'h5556_4C42;
  localparam logic [31:0] UVL_VERSION = 32'h0001_0005;
  localparam logic [31:0] TAP_IDCODE = 32'h1554_2001;

  // Register map, byte addresses
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_MODE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_RUN = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_CAPTURE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_DROOP = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_WDOG_QCH = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_WDOG_OTP = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_WDOG_RESET = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_WDOG_PROGRESS = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_TP_ENABLE = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_CAUSE = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_CLASS_LO = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_CLASS_HI = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_RETRIES = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_SIG_LO = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_SIG_HI = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_OTP_STATUS = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_DIAG_RUN = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_DIAG_CLEAN = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_FIFO_STATUS = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_FIFO_HEAD = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_FIFO_POP = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_TP_APPLIED = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_STATUS = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_MFG_MASK_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_MFG_OVR_COUNT = 12'h140;
  localparam logic [APB_ADDR_W-1:0] REG_MFG_OVR_BASE = 12'h180;
  localparam int unsigned REG_MFG_OVR_STRIDE = 16;
  localparam int unsigned REG_MFG_OVR_SEL = 0;
  localparam int unsigned REG_MFG_OVR_LO = 4;
  localparam int unsigned REG_MFG_OVR_HI = 8;

  // Register reset values
  localparam logic [SHIFT_LEN_W-1:0] SHIFT_LEN_RESET = 8'd200;
  localparam logic [INTERVAL_W-1:0] INTERVAL_LAST_RESET = 4'd15;
  localparam logic [PATTERN_W-1:0] PATTERN_LAST_RESET = 8'd255;
  localparam logic [WDOG_W-1:0] WDOG_QCH_RESET = 16'd4096;
  localparam logic [WDOG_W-1:0] WDOG_OTP_RESET = 16'd1024;
  localparam logic [WDOG_W-1:0] WDOG_RESET_RESET = 16'd65535;
  localparam logic [WDOG_W-1:0] WDOG_PROGRESS_RESET = 16'd4096;

  // Smallest accepted watchdog values. The three waits on an outside answer
  // need room for the request flop, the answer synchronizer and the answer
  // age; the progress watchdog must stay above the longest pause of a
  // fault-free run (the drain before the exit, the reads of a waiting window).
  localparam logic [WDOG_W-1:0] WDOG_QCH_MIN = 16'd16;
  localparam logic [WDOG_W-1:0] WDOG_OTP_MIN = 16'd16;
  localparam logic [WDOG_W-1:0] WDOG_RESET_MIN = 16'd16;
  localparam logic [WDOG_W-1:0] WDOG_PROGRESS_MIN = 16'd64;
  localparam logic [11:0] DROOP_RESUME_RESET = 12'd64;
  localparam logic [15:0] DROOP_LIMIT_RESET = 16'd4096;
  localparam int unsigned GUARD_BACKSTOP_CYCLES = 128;
  localparam int unsigned GUARD_CLEAR_RUN_MAX = 3;
  localparam int unsigned GUARD_RELEASE_CYCLES = 16;
  localparam int unsigned GUARD_PULSE_CYCLES = 1024;
  localparam int unsigned GUARD_IDLE_CYCLES = 32;

  // Modes and owners
  typedef enum logic {
    MODE_BIST = 1'b0,
    MODE_MFG  = 1'b1
  } mode_e;

  typedef enum logic [1:0] {
    OWNER_NONE = 2'd0,
    OWNER_APB  = 2'd1,
    OWNER_TAP  = 2'd2
  } owner_e;

  typedef enum logic {
    REQUESTER_APB = 1'b0,
    REQUESTER_TAP = 1'b1
  } requester_e;

  // Run result and interval class codes
  // Pass, intermittent and complete each differ from every other code in at
  // least two bits, so one stuck bit between the log and the register file
  // cannot turn a fail, a fault, a running or an empty log into one of them.
  // The eight codes not listed are never driven and read as a broken log.
  typedef enum logic [3:0] {
    RESULT_NONE         = 4'h0,
    RESULT_FAIL         = 4'h1,
    RESULT_BIST_FAULT   = 4'h2,
    RESULT_ABORTED      = 4'h4,
    RESULT_RUNNING      = 4'h7,
    RESULT_COMPLETE     = 4'hB,
    RESULT_INTERMITTENT = 4'hD,
    RESULT_PASS         = 4'hE
  } result_e;

  // Cause bits of the sticky log
  localparam int unsigned CAUSE_MISMATCH = 0;
  localparam int unsigned CAUSE_ABORT = 1;
  localparam int unsigned CAUSE_QDENY = 2;
  localparam int unsigned CAUSE_DROOP = 3;
  localparam int unsigned CAUSE_TIMEOUT_QCH = 4;
  localparam int unsigned CAUSE_TIMEOUT_OTP = 5;
  localparam int unsigned CAUSE_TIMEOUT_ACK = 6;
  localparam int unsigned CAUSE_TIMEOUT_PROGRESS = 7;
  localparam int unsigned CAUSE_OTP_UNCORRECTABLE = 8;
  localparam int unsigned CAUSE_OTP_HEADER = 9;
  localparam int unsigned CAUSE_RECORD_INDEX = 10;
  localparam int unsigned CAUSE_ONEHOT = 11;
  localparam int unsigned CAUSE_PRPG_PARITY = 12;
  localparam int unsigned CAUSE_MISR_PARITY = 13;
  localparam int unsigned CAUSE_COUNT = 14;
  localparam int unsigned CAUSE_CONFIG_PAIR = 15;
  localparam int unsigned CAUSE_RAILS = 16;
  localparam int unsigned CAUSE_CLKB_PHASE = 17;
  localparam int unsigned CAUSE_ABORT_EARLY = 18;
  localparam int unsigned CAUSE_TEST_POINT = 19;
  localparam int unsigned CAUSE_RUN_STATUS = 20;
  localparam int unsigned CAUSE_RUN_RECORD = 21;
  localparam int unsigned CAUSE_STREAM_PARITY = 22;
  localparam int unsigned CAUSE_STREAM_LENGTH = 23;

  // Register fields, laid out as the register map gives them. ID and VERSION
  // are package constants, and CAUSE, SIG_LO, SIG_HI, FIFO_POP, MFG_MASK_n,
  // MFG_OVR_LO_e and MFG_OVR_HI_e are whole words, so they have no struct.

  // RELEASE is a keyword, so its bit is named release_owner
  typedef struct packed {
    logic [31:4] reserved_31_4;
    logic        log_clear;
    logic        release_owner;
    logic        abort;
    logic        start;
  } reg_ctrl_t;

  typedef struct packed {
    logic [31:18]          reserved_31_18;
    logic                  start_blocked;
    logic                  error;
    logic [PATTERN_W-1:0]  pattern;
    logic [INTERVAL_W-1:0] interval;
    logic                  isolated;
    logic                  run_active;
    owner_e                owner;
  } reg_status_t;

  typedef struct packed {
    logic [31:6]        reserved_31_6;
    logic [RETRY_W-1:0] retry_limit;
    logic               reserved_3;
    logic               stop_on_fail;
    logic               diag_enable;
    mode_e              mode;
  } reg_mode_t;

  typedef struct packed {
    logic [31:24]           reserved_31_24;
    logic [SHIFT_LEN_W-1:0] shift_len;
    logic [PATTERN_W-1:0]   pattern_last;
    logic [7:4]             reserved_7_4;
    logic [INTERVAL_W-1:0]  interval_last;
  } reg_run_t;

  typedef struct packed {
    logic [31:8] reserved_31_8;
    logic [2:0]  stagger;
    logic        b_first;
    logic [1:0]  pulses_b_m1;
    logic [1:0]  pulses_a_m1;
  } reg_capture_t;

  typedef struct packed {
    logic [15:0]  limit;
    logic [15:12] reserved_15_12;
    logic [11:0]  resume;
  } reg_droop_t;

  // WDOG_QCH, WDOG_OTP, WDOG_RESET and WDOG_PROGRESS
  typedef struct packed {
    logic [31:16]      reserved_31_16;
    logic [WDOG_W-1:0] cycles;
  } reg_wdog_t;

  // TP_ENABLE and TP_APPLIED
  typedef struct packed {
    logic [31:16]         reserved_31_16;
    logic [TP_GROUPS-1:0] word;
  } reg_tp_t;

  typedef struct packed {
    logic [31:5] reserved_31_5;
    logic        error;
    result_e     result;
  } reg_result_t;

  // CLASS_LO holds intervals 0 to 7, CLASS_HI intervals 8 to 15
  typedef struct packed {result_e code;} reg_class_entry_t;

  typedef struct packed {reg_class_entry_t [NUM_INTERVALS_MAX/2-1:0] interval;} reg_class_t;

  typedef struct packed {logic [NUM_INTERVALS_MAX-1:0][RETRY_W-1:0] interval;} reg_retries_t;

  typedef struct packed {
    logic [31:17] reserved_31_17;
    logic         header_ok;
    logic [15:0]  corrected;
  } reg_otp_status_t;

  typedef struct packed {
    logic [NUM_INTERVALS_MAX-1:0] no_table;
    logic [NUM_INTERVALS_MAX-1:0] rerun;
  } reg_diag_run_t;

  typedef struct packed {
    logic [31:16]                 reserved_31_16;
    logic [NUM_INTERVALS_MAX-1:0] clean;
  } reg_diag_clean_t;

  typedef struct packed {
    logic [FAIL_DROP_W-1:0]  dropped;
    logic [15:5]             reserved_15_5;
    logic [FAIL_COUNT_W-1:0] count;
  } reg_fifo_status_t;

  typedef struct packed {
    logic [31:24]          reserved_31_24;
    logic [PATTERN_W-1:0]  pattern;
    logic [15:12]          reserved_15_12;
    logic [INTERVAL_W-1:0] interval;
    logic [7:1]            reserved_7_1;
    logic                  valid;
  } reg_fifo_head_t;

  typedef struct packed {
    logic [31:25]          reserved_31_25;
    logic                  active;
    logic [23:20]          reserved_23_20;
    logic [INTERVAL_W-1:0] interval;
    logic [15:0]           words;
  } reg_stream_status_t;

  typedef struct packed {
    logic [31:4]                reserved_31_4;
    logic [MFG_OVR_COUNT_W-1:0] count;
  } reg_mfg_ovr_count_t;

  typedef struct packed {
    logic [31:15]             reserved_31_15;
    logic [GROUP_W-1:0]       group;
    logic [RUN_PATTERN_W-1:0] pattern;
  } reg_mfg_ovr_sel_t;

  // Configuration
  typedef struct packed {
    logic [2:0] stagger;
    logic       b_first;
    logic [1:0] pulses_b_m1;
    logic [1:0] pulses_a_m1;
  } cap_cfg_t;

  typedef struct packed {
    mode_e                  mode;
    logic [INTERVAL_W-1:0]  interval_last;
    logic [PATTERN_W-1:0]   pattern_last;
    logic [SHIFT_LEN_W-1:0] shift_len;
  } cfg_len_t;

  typedef struct packed {
    cfg_len_t           len;
    logic               diag_enable;
    logic               stop_on_fail;
    logic [RETRY_W-1:0] retry_limit;
    cap_cfg_t           capture;
    logic [11:0]        droop_resume;
    logic [15:0]        droop_limit;
    logic [WDOG_W-1:0]  wdog_qch;
    logic [WDOG_W-1:0]  wdog_otp;
    logic [WDOG_W-1:0]  wdog_reset;
    logic [WDOG_W-1:0]  wdog_progress;
  } cfg_t;

  typedef struct packed {
    logic       start;
    logic       abort;
    logic       log_clear;
    requester_e requester;
  } cmd_t;

  // Top-up word of an interval record, all 0 for a pseudo-random interval
  typedef struct packed {
    logic [TOPUP_D_W-1:0]   det_patterns;
    logic [TOPUP_C_W-1:0]   channels;
    logic [OTP_ADDR_W-1:0]  stream_addr;
    logic [TOPUP_LEN_W-1:0] stream_len;
  } record_topup_t;

  // Interval record fields that the guard reads
  typedef struct packed {
    logic [INTERVAL_W-1:0] index;
    cap_cfg_t              capture;
    logic [2:0]            low_toggle;
    logic [7:0]            override_count;
    logic [OTP_ADDR_W-1:0] override_addr;
    logic [OTP_ADDR_W-1:0] diag_addr;
    logic [TP_GROUPS-1:0]  tp_word;
    logic [MISR_W-1:0]     signature;
    record_topup_t         topup;
  } record_head_t;

  // Interval record fields that the sequencer reads
  typedef struct packed {
    cap_cfg_t             capture;
    logic [2:0]           low_toggle;
    logic [TP_GROUPS-1:0] tp_word;
    logic [TOPUP_D_W-1:0] det_patterns;
    logic [TOPUP_C_W-1:0] channels;
  } record_seq_t;

  // Interval record as staged from OTP. The seed goes to uvl_prpg and the
  // mask base to uvl_xmask straight from the store.
  typedef struct packed {
    record_head_t          fields;
    logic [RING_W-1:0]     seed;
    logic [NUM_CHAINS-1:0] mask;
  } record_t;

  // Unload window tag, travels with the response data
  typedef struct packed {
    logic                  unload_valid;
    logic                  diag;
    logic [INTERVAL_W-1:0] interval;
    logic [PATTERN_W-1:0]  pattern;
    logic                  pattern_first;
    logic                  pattern_last;
    logic                  slot_first;
    logic                  slot_last;
  } win_tag_t;

  // Pattern that the next window unloads, held by uvl_seq from the decision
  // of one window's first slot until the decision of the next one
  typedef struct packed {
    logic                  valid;
    logic [INTERVAL_W-1:0] interval;
    logic [PATTERN_W-1:0]  pattern;
  } unload_next_t;

  // uvl_seq -> uvl_store
  typedef struct packed {
    logic                  start;
    logic                  restart;
    logic                  stop;
    logic [INTERVAL_W-1:0] first_index;
    logic                  release_stage;
    logic                  diag;
    unload_next_t          unload_next;
    // Drops every stream word read so far and restarts the stream reader:
    // at START, every retry and re-run, and the first step of every exit
    logic                  stream_flush;
  } seq_store_t;

  // uvl_store -> uvl_seq
  // unload_ready is high while everything that the unload of unload_next
  // needs from OTP (its override entries, and its diagnostic word in a
  // diagnostic re-run) is staged.
  typedef struct packed {
    logic        head_valid;
    record_seq_t head;
    logic        unload_ready;
  } store_seq_t;

  // uvl_store -> uvl_guard
  typedef struct packed {
    logic        otp_wait;
    logic        otp_issue;
    logic        header_ok;
    logic        bad_header;
    logic        uncorrectable;
    logic        corrected;
    logic        index_error;
    logic [15:0] corrected_count;
  } store_guard_t;

  // uvl_seq -> uvl_prpg
  typedef struct packed {
    logic                        clear;
    logic                        reseed;
    logic                        step;
    logic [NUM_CHAIN_GROUPS-1:0] hold_groups;
  } seq_prpg_t;

  // uvl_store -> uvl_decomp, head word of the stream buffer
  // parity is the XOR of the 64 corrected data bits, formed at the SECDED
  // decoder, and last marks the last word of its stream.
  typedef struct packed {
    logic                  valid;
    logic [OTP_DATA_W-1:0] data;
    logic                  parity;
    logic                  last;
  } store_stream_t;

  // uvl_decomp -> uvl_store, the unpacker takes the head word
  typedef struct packed {logic pop;} decomp_store_t;

  // uvl_seq -> uvl_decomp
  // sample loads tester_si in manufacturing mode. stream_step loads the next
  // C stream bits into the injection register for the ring step of the next
  // cycle in a deterministic shift slot, and stream_last marks the step of
  // the last deterministic slot of an attempt, after which the unpacker
  // leaves its word. channels is C of the interval in use, and flush drops
  // the unpacker's word.
  typedef struct packed {
    logic sample;
    logic                 stream_step;
    logic                 stream_last;
    logic [TOPUP_C_W-1:0] channels;
    logic                 flush;
  } seq_decomp_t;

  // uvl_decomp -> uvl_seq, the unpacker holds the C bits of the next slot
  typedef struct packed {logic ready;} decomp_seq_t;

  // uvl_decomp -> uvl_guard
  // word_done is high in the cycle in which decomp_prpg_t carries the last
  // slice of a stream word, with the parity and last flag that travelled with
  // the word. flush is high when the unpacker drops its word.
  typedef struct packed {
    logic word_done;
    logic parity;
    logic last;
    logic flush;
  } decomp_guard_t;

  // uvl_decomp -> uvl_prpg
  typedef struct packed {
    logic              valid;
    logic [RING_W-1:0] inject;
  } decomp_prpg_t;

  // uvl_prpg -> uvl_guard
  typedef struct packed {
    logic parity_predicted;
    logic parity_actual;
  } prpg_guard_t;

  // uvl_seq -> uvl_compact, uvl_xmask
  typedef struct packed {
    logic sample;
    win_tag_t     tag;
  } seq_unload_t;

  // uvl_seq -> uvl_xmask, load-side commit of the store's mask base
  typedef struct packed {logic commit;} seq_xmask_t;

  // uvl_compact -> uvl_misr
  // parity is the XOR of the diagnostic group parities of the same sample,
  // which equals the parity of data because every column has three inputs.
  // tag_parity is the parity of tag, predicted where the tag enters the
  // compactor. check_error is the compactor's own sticky parity error.
  typedef struct packed {
    logic              valid;
    logic [MISR_W-1:0] data;
    logic              parity;
    win_tag_t          tag;
    logic              tag_parity;
    logic              check_error;
  } compact_misr_t;

  // uvl_misr -> uvl_guard
  typedef struct packed {
    logic              sig_valid;
    logic [MISR_W-1:0] signature;
    win_tag_t          tag;
    logic              parity_error;
  } misr_guard_t;

  // uvl_seq -> uvl_occ
  typedef struct packed {
    logic     run;
    logic     shift;
    logic     capture;
    cap_cfg_t capture_cfg;
    logic     stop;
  } seq_occ_t;

  // uvl_occ -> uvl_seq, b_edge is high in every cycle that ends at a B edge
  typedef struct packed {
    logic capture_busy;
    logic capture_done;
    logic test_clocks;
    logic b_edge;
  } occ_seq_t;

  // uvl_isol -> uvl_occ
  typedef struct packed {
    logic takeover;
    logic handback;
  } isol_occ_t;

  // uvl_occ -> uvl_isol
  typedef struct packed {
    logic test_clocks;
    logic functional_clocks;
  } occ_isol_t;

  // uvl_occ -> uvl_guard
  typedef struct packed {
    logic shift_pulse;
    logic capture_pulse_a;
    logic capture_pulse_b;
    logic capture_start;
    logic phase_error;
  } occ_guard_t;

  // uvl_seq -> uvl_isol
  typedef struct packed {
    logic entry;
    logic cancel;
    logic exit;
    logic scan_en;
    logic windows;
  } seq_isol_t;

  // uvl_isol -> uvl_seq
  typedef struct packed {
    logic entry_done;
    logic cancelled;
    logic exit_done;
    logic pause;
    logic denied;
    logic droop_abort;
  } isol_seq_t;

  // uvl_isol -> uvl_guard
  typedef struct packed {
    logic qch_wait;
    logic ready_wait;
    logic ack_wait;
    logic all_accepted;
    logic handoff_request;
    logic pause;
    logic denied;
    logic cancelled;
    logic droop_abort;
    logic busy;
  } isol_guard_t;

  // uvl_guard -> uvl_seq
  typedef struct packed {
    logic                  exit_run;
    logic                  retry;
    logic                  retry_diag;
    logic [INTERVAL_W-1:0] retry_interval;
    logic                  stop;
    logic                  qch_timeout;
  } guard_seq_t;

  // uvl_guard -> uvl_diag, an interval that failed without a diagnostic table,
  // and the exit order of the run
  typedef struct packed {
    logic                  no_table;
    logic [INTERVAL_W-1:0] interval;
    logic                  exit_run;
  } guard_diag_t;

  // uvl_guard -> uvl_isol and top-level backstop
  typedef struct packed {
    logic force_safe;
    logic hold_quiesce;
  } guard_isol_t;

  // uvl_seq -> uvl_guard
  typedef struct packed {
    logic                  run_active;
    logic                  load_commit;
    logic                  pending_load;
    logic                  window_start;
    logic                  retry_start;
    logic                  progress;
    logic                  record_wait;
    // A deterministic shift slot waits for stream bits
    logic                  stream_wait;
    logic                  flush_done;
    logic [INTERVAL_W-1:0] interval;
    // High in the first cycle in which tp_en shows a newly committed word
    logic                  tp_commit;
  } seq_guard_t;

  // BIST-mode mask override entry from an interval record's table
  typedef struct packed {
    logic [INTERVAL_W-1:0]    interval;
    logic [PATTERN_W-1:0]     pattern;
    logic [GROUP_W-1:0]       group;
    logic [CHAIN_GROUP_W-1:0] word;
  } override_entry_t;

  // Manufacturing-mode override register entry, keyed by run pattern number
  typedef struct packed {
    logic [RUN_PATTERN_W-1:0] pattern;
    logic [GROUP_W-1:0]       group;
    logic [CHAIN_GROUP_W-1:0] word;
  } mfg_override_t;

  // uvl_access -> uvl_xmask, manufacturing-mode mask registers
  typedef struct packed {
    logic [NUM_CHAINS-1:0]             mask;
    logic [MFG_OVR_COUNT_W-1:0]        override_count;
    mfg_override_t [MFG_OVERRIDES-1:0] overrides;
  } access_xmask_t;

  // uvl_store -> uvl_xmask, override entries for the stage
  // clear empties the stage, push writes one entry into it
  typedef struct packed {
    logic            clear;
    logic            push;
    override_entry_t entry;
  } store_xmask_t;

  // OTP read kinds of uvl_store
  typedef enum logic [2:0] {
    STORE_READ_HEADER = 3'd0,
    STORE_READ_RECORD = 3'd1,
    STORE_READ_KEY    = 3'd2,
    STORE_READ_WORD   = 3'd3,
    STORE_READ_DIAG   = 3'd4,
    STORE_READ_STREAM = 3'd5
  } store_read_e;

  // uvl_store -> uvl_diag, diagnostic table word of one pattern
  typedef struct packed {
    logic                  valid;
    logic [INTERVAL_W-1:0] interval;
    logic [PATTERN_W-1:0]  pattern;
    logic [OTP_DATA_W-1:0] word;
  } store_diag_t;

  // uvl_compact -> uvl_diag, parity of each 16-chain group of one masked
  // response shift, registered with the compactor output and its tag
  typedef struct packed {
    logic                       valid;
    logic [NUM_DIAG_GROUPS-1:0] parity;
    win_tag_t                   tag;
  } compact_diag_t;

  // uvl_seq -> uvl_compact, manufacturing-mode tester framing
  // sync is high in the cycle that ends at edge E_n + 2 of each warm-up slot
  // n, so the framing register loads at E_n + 2, and odd is set with it for
  // odd n
  typedef struct packed {
    logic sync;
    logic odd;
  } seq_tester_t;

  // Fail FIFO entry
  typedef struct packed {
    logic [INTERVAL_W-1:0]      interval;
    logic [PATTERN_W-1:0]       pattern;
    logic [NUM_DIAG_GROUPS-1:0] groups;
  } fail_entry_t;

  // uvl_diag -> uvl_access
  typedef struct packed {
    logic                         head_valid;
    fail_entry_t                  head;
    logic [FAIL_COUNT_W-1:0]      count;
    logic [FAIL_DROP_W-1:0]       dropped;
    logic [NUM_INTERVALS_MAX-1:0] rerun;
    logic [NUM_INTERVALS_MAX-1:0] no_table;
    logic [NUM_INTERVALS_MAX-1:0] clean;
  } diag_access_t;

  // uvl_store -> uvl_access, progress of the top-up stream that the
  // decompressor takes words from. words counts the words that have left the
  // stream buffer since that stream last started at its base, and active is
  // high while the stream has words that have not left it.
  typedef struct packed {
    logic                  active;
    logic [INTERVAL_W-1:0] interval;
    logic [15:0]           words;
  } stream_status_t;

  // uvl_access -> uvl_diag, pop of the FIFO head by a read of FIFO_POP
  typedef struct packed {logic pop;} access_diag_t;

  // Sticky log, read through uvl_access. run_lock and safe_hold come first
  // so that the bit numbers of the retries and below, which the self-fault
  // lists name, stay.
  typedef struct packed {
    logic                                      run_lock;
    logic                                      safe_hold;
    result_e                                   result;
    logic [CAUSE_W-1:0]                        cause;
    result_e [NUM_INTERVALS_MAX-1:0]           interval_class;
    logic [NUM_INTERVALS_MAX-1:0][RETRY_W-1:0] interval_retries;
    logic [MISR_W-1:0]                         signature;
    logic                                      error;
  } log_t;

  // Status summary, read through uvl_access
  typedef struct packed {
    logic                  run_active;
    logic                  isol_busy;
    logic [INTERVAL_W-1:0] interval;
    logic [PATTERN_W-1:0]  pattern;
    logic [TP_GROUPS-1:0]  tp_applied;
  } status_t;

  // One-hot state encodings
  typedef enum logic [9:0] {
    SEQ_IDLE    = 10'b00_0000_0001,
    SEQ_ENTRY   = 10'b00_0000_0010,
    SEQ_SETTLE  = 10'b00_0000_0100,
    SEQ_RECORD  = 10'b00_0000_1000,
    SEQ_SHIFT   = 10'b00_0001_0000,
    SEQ_CAPTURE = 10'b00_0010_0000,
    SEQ_DRAIN   = 10'b00_0100_0000,
    SEQ_HALT    = 10'b00_1000_0000,
    SEQ_EXIT    = 10'b01_0000_0000,
    SEQ_CANCEL  = 10'b10_0000_0000
  } seq_state_e;

  typedef enum logic [5:0] {
    OCC_FUNCTIONAL = 6'b00_0001,
    OCC_TO_TEST    = 6'b00_0010,
    OCC_TEST       = 6'b00_0100,
    OCC_CAPTURE    = 6'b00_1000,
    OCC_TO_FUNC    = 6'b01_0000,
    OCC_HALT       = 6'b10_0000
  } occ_state_e;

  typedef enum logic [15:0] {
    ISOL_IDLE        = 16'b0000_0000_0000_0001,
    ISOL_QUIESCE     = 16'b0000_0000_0000_0010,
    ISOL_CANCEL_WAIT = 16'b0000_0000_0000_0100,
    ISOL_CANCEL_RUN  = 16'b0000_0000_0000_1000,
    ISOL_CLAMP       = 16'b0000_0000_0001_0000,
    ISOL_TAKEOVER    = 16'b0000_0000_0010_0000,
    ISOL_ACTIVE      = 16'b0000_0000_0100_0000,
    ISOL_SE_OFF      = 16'b0000_0000_1000_0000,
    ISOL_HANDOFF     = 16'b0000_0001_0000_0000,
    ISOL_HANDBACK    = 16'b0000_0010_0000_0000,
    ISOL_RELEASE     = 16'b0000_0100_0000_0000,
    ISOL_UNCLAMP     = 16'b0000_1000_0000_0000,
    ISOL_WAKE        = 16'b0001_0000_0000_0000,
    ISOL_SAFE        = 16'b0010_0000_0000_0000,
    ISOL_EXIT_DONE   = 16'b0100_0000_0000_0000,
    ISOL_CANCEL_DONE = 16'b1000_0000_0000_0000
  } isol_state_e;

  typedef enum logic [5:0] {
    STORE_IDLE   = 6'b00_0001,
    STORE_HEADER = 6'b00_0010,
    STORE_FETCH  = 6'b00_0100,
    STORE_WAIT   = 6'b00_1000,
    STORE_FULL   = 6'b01_0000,
    STORE_ERROR  = 6'b10_0000
  } store_state_e;

  // Phase-shifter and compactor taps
  // The rows come from uvl_table_pkg, which is generated together with its
  // proof of separation, so a change goes through the generator. The indices
  // stay int for the callers' loop variables, and only their low bits select
  // a row and a tap.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned ps_tap(input int unsigned chain, input int unsigned k);
    ps_tap = uvl_table_pkg::PS_TAP_TABLE[chain][k];
  endfunction

  function automatic int unsigned cp_tap(input int unsigned chain, input int unsigned k);
    cp_tap = uvl_table_pkg::CP_TAP_TABLE[chain][k];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Compactor column of chain j as a 64-bit mask
  function automatic logic [MISR_W-1:0] cp_column(input int unsigned chain);
    cp_column = '0;
    for (int unsigned k = 0; k < 3; k++) begin
      cp_column[cp_tap(chain, k)] = 1'b1;
    end
  endfunction

  // Second compactor level: MISR input m drives tester output m mod 8
  function automatic int unsigned tester_tap(input int unsigned misr_bit);
    tester_tap = misr_bit % NUM_CHANNELS;
  endfunction

  // Galois step: multiply by x modulo the polynomial
  function automatic logic [63:0] galois_step(input logic [63:0] state, input logic [63:0] poly);
    galois_step = {state[62:0], 1'b0} ^ (state[63] ? poly : 64'h0);
  endfunction

endpackage
