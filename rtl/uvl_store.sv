// OTP reader for the interval records, override tables, diagnostic words and
// top-up streams
//
// After a start we check the header, then read the run's records word by word
// into two staging stages and present the oldest complete stage until the
// sequencer releases it. The stream reader and the table reader share the read
// engine and go first, in that order, because a stream word is needed within
// a few slots, a table word a pattern ahead and a record an interval ahead.
// Any uncorrectable word or bad header, record, table or stream stops every
// read until the next start or stop.
module uvl_store
  import uvl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input seq_store_t    seq_store_ctrl,
    // Only the mode, the pattern count and the last interval are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_len_t      access_store_len,
    /* verilator lint_on UNUSEDSIGNAL */
    input seq_unload_t   seq_unload_tag,
    input decomp_store_t decomp_store_pop,

    output logic                   otp_req,
    output logic [ OTP_ADDR_W-1:0] otp_addr,
    input  logic                   otp_rvalid,
    input  logic [ OTP_DATA_W-1:0] otp_rdata,
    input  logic [OTP_CHECK_W-1:0] otp_rcheck,
    input  logic                   otp_rerror,

    output store_seq_t                      store_seq_record,
    output record_head_t                    store_guard_record,
    output logic           [    RING_W-1:0] store_prpg_seed,
    output logic           [NUM_CHAINS-1:0] store_xmask_base,
    output store_guard_t                    store_guard_status,
    output store_state_e                    store_guard_state,
    output store_xmask_t                    store_xmask_stage,
    output store_diag_t                     store_diag_word,
    output store_stream_t                   store_decomp_stream,
    output stream_status_t                  store_access_stream
);

  localparam int unsigned NumStages = 2;
  localparam int unsigned WordW = 4;
  localparam int unsigned RecordWordLast = OTP_RECORD_WORDS - 1;
  localparam int unsigned RecordWordLastTopup = OTP_RECORD_WORDS_TOPUP - 1;
  localparam int unsigned CountW = 16;
  localparam int unsigned BitIndexW = $clog2(OTP_DATA_W);

  // Header fields
  localparam int unsigned HeaderMagicLsb = 32;
  localparam int unsigned HeaderVersionLsb = 24;
  localparam int unsigned HeaderCountLsb = 16;
  localparam int unsigned HeaderCountW = 5;

  // Record word 0 fields
  localparam int unsigned ControlIndexLsb = 0;
  localparam int unsigned ControlPulsesALsb = 8;
  localparam int unsigned ControlPulsesBLsb = 10;
  localparam int unsigned ControlBFirstBit = 12;
  localparam int unsigned ControlStaggerLsb = 13;
  localparam int unsigned ControlLowToggleLsb = 16;
  localparam int unsigned ControlOverrideCountLsb = 24;
  localparam int unsigned ControlOverrideAddrLsb = 32;
  localparam int unsigned ControlDiagAddrLsb = 48;
  localparam logic [2:0] StaggerRefused = 3'd7;

  // Record word 12 fields
  localparam int unsigned TopupDLsb = 0;
  localparam int unsigned TopupCLsb = 16;
  localparam int unsigned TopupAddrLsb = 32;
  localparam int unsigned TopupLenLsb = 48;

  // Read tag, index is the interval of a stream word too
  typedef struct packed {
    store_read_e           kind;
    logic                  stage;
    logic [INTERVAL_W-1:0] index;
    logic [WordW-1:0]      word;
    logic                  stream_first;
    logic                  stream_last;
    logic [BitIndexW-1:0]  stream_last_bit;
  } read_tag_t;

  localparam int unsigned TagW = $bits(read_tag_t);

  // Commands
  logic cmd_start;
  logic cmd_stop;
  logic cmd_restart;
  logic cmd_release;

  // A manufacturing run reads nothing from OTP, so a start in that mode is
  // ignored even if it comes
  assign cmd_stop    = seq_store_ctrl.stop;
  assign cmd_start   = seq_store_ctrl.start && !cmd_stop && (access_store_len.mode == MODE_BIST);
  assign cmd_restart = seq_store_ctrl.restart && !cmd_stop && !cmd_start;
  assign cmd_release = seq_store_ctrl.release_stage;

  // State
  store_state_e                                  state_q;
  store_state_e                                  state_d;
  logic                                          header_requested_q;
  logic                                          topup_image_q;
  logic          [INTERVAL_W-1:0]                last_index_q;
  logic          [INTERVAL_W-1:0]                fetch_index_q;
  logic          [     WordW-1:0]                fetch_word_q;
  logic                                          fetch_stage_q;
  logic                                          head_stage_q;
  logic          [ NumStages-1:0]                stage_busy_q;
  logic          [ NumStages-1:0]                stage_read_q;
  logic          [ NumStages-1:0]                stage_valid_q;
  record_t       [ NumStages-1:0]                stage_record_q;
  logic          [ NumStages-1:0][BitIndexW-1:0] stage_last_bit_q;
  record_topup_t [ NumStages-1:0]                stage_guard_topup_q;

  logic                                          state_idle;
  logic                                          state_header;
  logic                                          state_fetch;
  logic                                          state_full;
  logic                                          state_wait;
  logic                                          state_error;

  assign state_idle   = state_q[$clog2(STORE_IDLE)];
  assign state_header = state_q[$clog2(STORE_HEADER)];
  assign state_fetch  = state_q[$clog2(STORE_FETCH)];
  assign state_full   = state_q[$clog2(STORE_FULL)];
  assign state_wait   = state_q[$clog2(STORE_WAIT)];
  assign state_error  = state_q[$clog2(STORE_ERROR)];

  // Commands that drop the stages
  logic restart_taken;
  logic drop_stages;

  assign restart_taken = cmd_restart && (state_header || state_fetch || state_full || state_wait);
  assign drop_stages   = cmd_stop || cmd_start || restart_taken;

  // Read engine
  logic                       read_req_valid;
  logic      [OTP_ADDR_W-1:0] read_req_addr;
  read_tag_t                  read_req_tag;
  logic                       read_req_ready;
  logic                       read_flush;
  logic                       read_rsp_valid;
  logic      [OTP_DATA_W-1:0] read_rsp_data;
  read_tag_t                  read_rsp_tag;
  logic                       read_rsp_corrected;
  logic                       read_rsp_seen;
  logic                       read_rsp_uncorrectable;
  logic                       read_otp_wait;

  uvl_store_read #(
      .TAG_W(TagW)
  ) u_read (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .client_req_valid        (read_req_valid),
      .client_req_addr         (read_req_addr),
      .client_req_tag          (read_req_tag),
      .client_req_ready        (read_req_ready),
      .client_flush            (read_flush),
      .client_rsp_valid        (read_rsp_valid),
      .client_rsp_data         (read_rsp_data),
      .client_rsp_tag          (read_rsp_tag),
      .client_rsp_corrected    (read_rsp_corrected),
      .client_rsp_seen         (read_rsp_seen),
      .client_rsp_uncorrectable(read_rsp_uncorrectable),
      .otp_req                 (otp_req),
      .otp_addr                (otp_addr),
      .otp_rvalid              (otp_rvalid),
      .otp_rdata               (otp_rdata),
      .otp_rcheck              (otp_rcheck),
      .otp_rerror              (otp_rerror),
      .otp_wait                (read_otp_wait)
  );

  // Top-up word check results
  logic                    topup_done;
  logic                    topup_bad;
  logic                    topup_done_stage;
  logic [   BitIndexW-1:0] topup_last_bit;

  // Response checks
  logic                    rsp_header;
  logic                    rsp_record;
  logic                    rsp_control;
  logic                    rsp_topup;
  logic [HeaderCountW-1:0] rsp_header_count;
  logic [             7:0] rsp_header_version;
  logic                    rsp_header_good;
  logic                    rsp_uncorrectable;
  logic                    rsp_bad_header;
  logic                    rsp_bad_field;
  logic                    rsp_index_error;
  logic                    rsp_stream_bad;
  logic                    rsp_stream_drop;
  logic                    rsp_error;
  logic                    rsp_record_done;
  logic                    rsp_record_stage;

  logic                    rsp_clean;
  logic                    rsp_table;
  logic                    rsp_table_bad;

  assign rsp_clean = read_rsp_valid && !read_rsp_uncorrectable;
  assign rsp_header = rsp_clean && (read_rsp_tag.kind == STORE_READ_HEADER);
  assign rsp_record = rsp_clean && (read_rsp_tag.kind == STORE_READ_RECORD);
  assign rsp_table = rsp_clean && (read_rsp_tag.kind inside {STORE_READ_KEY, STORE_READ_WORD,
      STORE_READ_DIAG});
  assign rsp_control = rsp_record && (read_rsp_tag.word == WordW'(REC_WORD_CONTROL));
  assign rsp_topup = rsp_record && (read_rsp_tag.word == WordW'(REC_WORD_TOPUP));
  assign rsp_header_count = read_rsp_data[HeaderCountLsb+:HeaderCountW];
  assign rsp_header_version = read_rsp_data[HeaderVersionLsb+:8];

  assign rsp_header_good =
      (read_rsp_data[HeaderMagicLsb+:32] == OTP_MAGIC) &&
      ((rsp_header_version == OTP_VERSION) || (rsp_header_version == OTP_VERSION_TOPUP)) &&
      (rsp_header_count > HeaderCountW'(last_index_q));

  // A stream word dropped after a flush is read again, so it raises nothing
  assign rsp_uncorrectable = read_rsp_valid && read_rsp_uncorrectable && !rsp_stream_drop;
  assign rsp_bad_header = rsp_header && !rsp_header_good;
  assign rsp_bad_field = (rsp_control && (read_rsp_data[ControlStaggerLsb+:3] == StaggerRefused)) ||
      topup_bad || rsp_stream_bad;
  assign rsp_index_error = rsp_control &&
      (read_rsp_data[ControlIndexLsb+:INTERVAL_W] != read_rsp_tag.index);
  assign rsp_error = rsp_uncorrectable || rsp_bad_header || rsp_bad_field || rsp_index_error ||
      rsp_table_bad;

  // A record of a version 0x02 image is done when its top-up word has passed
  // the check, one cycle after word 12 has come in
  always_comb begin
    if (topup_image_q) begin
      rsp_record_done  = topup_done && !rsp_error;
      rsp_record_stage = topup_done_stage;
    end else begin
      rsp_record_done  = rsp_record && !rsp_error && (read_rsp_tag.word == WordW'(RecordWordLast));
      rsp_record_stage = read_rsp_tag.stage;
    end
  end

  // Top-up word check
  uvl_store_topup #(
      .BIT_INDEX_W(BitIndexW)
  ) u_topup (
      .clk               (clk),
      .rst_n             (rst_n),
      .check_load        (rsp_topup && topup_image_q && !drop_stages),
      .check_stage       (read_rsp_tag.stage),
      .check_word        (read_rsp_data),
      .check_low_toggle  (stage_record_q[read_rsp_tag.stage].fields.low_toggle),
      .check_pattern_last(access_store_len.pattern_last),
      .check_shift_len   (access_store_len.shift_len),
      .check_done        (topup_done),
      .check_bad         (topup_bad),
      .check_done_stage  (topup_done_stage),
      .check_last_bit    (topup_last_bit)
  );

  // Table reader
  logic                         table_enable;
  logic                         table_start;
  logic        [INTERVAL_W-1:0] table_interval;
  logic                         table_desc_valid;
  logic        [           7:0] table_desc_count;
  logic        [OTP_ADDR_W-1:0] table_desc_addr;
  logic        [OTP_ADDR_W-1:0] table_desc_diag_addr;
  logic                         table_req_valid;
  logic        [OTP_ADDR_W-1:0] table_req_addr;
  store_read_e                  table_req_kind;
  logic                         table_req_issue;
  logic                         table_unload_staged;

  assign table_enable = state_fetch || state_full || state_wait;
  assign table_start  = cmd_start || restart_taken;

  // The record of the table being read is whichever stage holds its index
  // The walk may take a record whose words have all been asked for but not yet
  // checked, so that its first key waits at the read engine when the record's
  // last word is answered. Word 0, which holds the count and the addresses,
  // was checked long before. A later word that fails flushes the key read
  // before its answer leaves the decoder, and stops the walk.
  always_comb begin
    table_desc_valid     = 1'b0;
    table_desc_count     = stage_record_q[0].fields.override_count;
    table_desc_addr      = stage_record_q[0].fields.override_addr;
    table_desc_diag_addr = stage_record_q[0].fields.diag_addr;
    for (int unsigned s = 0; s < NumStages; s++) begin
      if ((stage_valid_q[s] || stage_read_q[s]) &&
          (stage_record_q[s].fields.index == table_interval)) begin
        table_desc_valid     = 1'b1;
        table_desc_count     = stage_record_q[s].fields.override_count;
        table_desc_addr      = stage_record_q[s].fields.override_addr;
        table_desc_diag_addr = stage_record_q[s].fields.diag_addr;
      end
    end
  end

  uvl_store_table u_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .table_start        (table_start),
      .table_stop         (cmd_stop),
      .table_enable       (table_enable),
      .table_diag         (seq_store_ctrl.diag),
      .table_first_index  (seq_store_ctrl.first_index),
      .table_last_index   (last_index_q),
      .table_pattern_last (access_store_len.pattern_last),
      .table_interval     (table_interval),
      .desc_valid         (table_desc_valid),
      .desc_count         (table_desc_count),
      .desc_addr          (table_desc_addr),
      .desc_diag_addr     (table_desc_diag_addr),
      .table_req_valid    (table_req_valid),
      .table_req_addr     (table_req_addr),
      .table_req_kind     (table_req_kind),
      .table_req_issue    (table_req_issue),
      .table_rsp_valid    (rsp_table),
      .table_rsp_kind     (read_rsp_tag.kind),
      .table_rsp_data     (read_rsp_data),
      .table_rsp_bad      (rsp_table_bad),
      .seq_unload_tag     (seq_unload_tag),
      .table_unload_next  (seq_store_ctrl.unload_next),
      .table_unload_staged(table_unload_staged),
      .store_xmask_stage  (store_xmask_stage),
      .store_diag_word    (store_diag_word)
  );

  // Stream reader
  logic                           stream_desc_valid;
  record_topup_t                  stream_desc_topup;
  logic          [ BitIndexW-1:0] stream_desc_last_bit;
  logic          [INTERVAL_W-1:0] stream_interval;
  logic                           stream_req_valid;
  logic          [OTP_ADDR_W-1:0] stream_req_addr;
  logic                           stream_req_first;
  logic                           stream_req_last;
  logic          [ BitIndexW-1:0] stream_req_last_bit;
  logic                           stream_req_issue;

  always_comb begin
    stream_desc_valid    = 1'b0;
    stream_desc_topup    = stage_record_q[0].fields.topup;
    stream_desc_last_bit = stage_last_bit_q[0];
    for (int unsigned s = 0; s < NumStages; s++) begin
      if (stage_valid_q[s] && (stage_record_q[s].fields.index == stream_interval)) begin
        stream_desc_valid    = 1'b1;
        stream_desc_topup    = stage_record_q[s].fields.topup;
        stream_desc_last_bit = stage_last_bit_q[s];
      end
    end
  end

  uvl_store_stream #(
      .BIT_INDEX_W(BitIndexW)
  ) u_stream (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .stream_start            (table_start),
      .stream_stop             (cmd_stop),
      .stream_flush            (seq_store_ctrl.stream_flush),
      .stream_enable           (table_enable),
      .stream_status_clear     (seq_store_ctrl.start),
      .stream_first_index      (seq_store_ctrl.first_index),
      .stream_last_index       (last_index_q),
      .stream_interval         (stream_interval),
      .desc_valid              (stream_desc_valid),
      .desc_topup              (stream_desc_topup),
      .desc_last_bit           (stream_desc_last_bit),
      .stream_req_valid        (stream_req_valid),
      .stream_req_addr         (stream_req_addr),
      .stream_req_first        (stream_req_first),
      .stream_req_last         (stream_req_last),
      .stream_req_last_bit     (stream_req_last_bit),
      .stream_req_issue        (stream_req_issue),
      .stream_read_flush       (read_flush),
      .stream_rsp_valid        (read_rsp_valid && (read_rsp_tag.kind == STORE_READ_STREAM)),
      .stream_rsp_uncorrectable(read_rsp_uncorrectable),
      .stream_rsp_data         (read_rsp_data),
      .stream_rsp_first        (read_rsp_tag.stream_first),
      .stream_rsp_last         (read_rsp_tag.stream_last),
      .stream_rsp_interval     (read_rsp_tag.index),
      .stream_rsp_last_bit     (read_rsp_tag.stream_last_bit),
      .stream_rsp_drop         (rsp_stream_drop),
      .stream_rsp_bad          (rsp_stream_bad),
      .decomp_store_pop        (decomp_store_pop),
      .store_decomp_stream     (store_decomp_stream),
      .store_access_stream     (store_access_stream)
  );

  // Request side
  logic fetch_stage_free;
  logic fetch_last_word;
  logic fetch_issue;
  logic header_issue;
  logic table_want;
  logic fetch_open;

  // Record 0 leaves in the cycle after the header answer, while the header
  // is still in the decoder. A bad header flushes it before its answer is
  // used, and nothing is asked for a run with no record to read.
  assign fetch_open = state_fetch ||
      (state_header && header_requested_q && (fetch_index_q <= last_index_q));

  assign table_want = table_enable && table_req_valid;
  assign fetch_stage_free = (fetch_word_q != '0) || !stage_busy_q[fetch_stage_q];
  assign fetch_last_word = fetch_word_q ==
      (topup_image_q ? WordW'(RecordWordLastTopup) : WordW'(RecordWordLast));
  assign header_issue = state_header && !header_requested_q && read_req_ready && !read_flush;
  assign stream_req_issue = stream_req_valid && read_req_ready && !read_flush;
  assign table_req_issue = table_want && !stream_req_valid && read_req_ready && !read_flush;
  assign fetch_issue = fetch_open && fetch_stage_free && !table_want && !stream_req_valid &&
      read_req_ready && !read_flush;

  always_comb begin
    read_req_valid    = 1'b0;
    read_req_addr     = OTP_HEADER_ADDR;
    read_req_tag      = '0;
    read_req_tag.kind = STORE_READ_HEADER;
    if (state_header && !header_requested_q) begin
      read_req_valid = !read_flush;
    end else if (stream_req_valid) begin
      read_req_valid               = !read_flush;
      read_req_addr                = stream_req_addr;
      read_req_tag.kind            = STORE_READ_STREAM;
      read_req_tag.index           = stream_interval;
      read_req_tag.stream_first    = stream_req_first;
      read_req_tag.stream_last     = stream_req_last;
      read_req_tag.stream_last_bit = stream_req_last_bit;
    end else if (table_want) begin
      read_req_valid    = !read_flush;
      read_req_addr     = table_req_addr;
      read_req_tag.kind = table_req_kind;
    end else if (fetch_open) begin
      read_req_valid     = fetch_stage_free && !read_flush;
      read_req_addr      = OTP_RECORD_BASE + OTP_ADDR_W'({fetch_index_q, fetch_word_q});
      read_req_tag.kind  = STORE_READ_RECORD;
      read_req_tag.stage = fetch_stage_q;
      read_req_tag.index = fetch_index_q;
      read_req_tag.word  = fetch_word_q;
    end
  end

  // Every command and every error drops the reads in flight
  assign read_flush = cmd_stop || cmd_start || (cmd_restart && !state_idle &&
      !state_error) || rsp_error;

  // State machine
  always_comb begin
    state_d = state_q;
    case (1'b1)
      state_idle:  ;
      state_header: begin
        if (rsp_header && rsp_header_good) begin
          state_d = (fetch_index_q > last_index_q) ? STORE_WAIT : STORE_FETCH;
        end
      end
      state_fetch: begin
        if (fetch_issue && fetch_last_word && (fetch_index_q == last_index_q)) begin
          state_d = STORE_WAIT;
        end else if (!fetch_stage_free) begin
          state_d = STORE_FULL;
        end
      end
      state_full: begin
        if (!stage_busy_q[fetch_stage_q]) begin
          state_d = STORE_FETCH;
        end
      end
      state_wait:  ;
      state_error: ;
      default:     state_d = STORE_ERROR;
    endcase

    // An error found in the same cycle as a restart still stops the fetch
    if (cmd_restart) begin
      if (state_fetch || state_full || state_wait) begin
        state_d = STORE_FETCH;
      end else if (state_header) begin
        state_d = STORE_HEADER;
      end
    end
    if (rsp_error) begin
      state_d = STORE_ERROR;
    end
    if (cmd_start) begin
      state_d = STORE_HEADER;
    end
    if (cmd_stop) begin
      state_d = STORE_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STORE_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Header request and run bounds

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_requested_q <= 1'b0;
      topup_image_q      <= 1'b0;
      last_index_q       <= '0;
    end else begin
      if (cmd_start || cmd_stop || (restart_taken && state_header)) begin
        header_requested_q <= 1'b0;
      end else if (header_issue) begin
        header_requested_q <= 1'b1;
      end

      if (cmd_start) begin
        last_index_q <= access_store_len.interval_last;
      end

      if (cmd_start) begin
        topup_image_q <= 1'b0;
      end else if (rsp_header && rsp_header_good) begin
        topup_image_q <= rsp_header_version == OTP_VERSION_TOPUP;
      end
    end
  end

  // Fetch position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_index_q <= '0;
      fetch_word_q  <= '0;
      fetch_stage_q <= 1'b0;
    end else begin
      if (cmd_start || restart_taken) begin
        fetch_index_q <= seq_store_ctrl.first_index;
        fetch_word_q  <= '0;
        fetch_stage_q <= 1'b0;
      end else if (fetch_issue) begin
        if (fetch_last_word) begin
          fetch_index_q <= fetch_index_q + 1'b1;
          fetch_word_q  <= '0;
          fetch_stage_q <= !fetch_stage_q;
        end else begin
          fetch_word_q <= fetch_word_q + 1'b1;
        end
      end
    end
  end

  // Stage occupancy
  logic head_release;

  assign head_release = cmd_release && stage_valid_q[head_stage_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_busy_q  <= '0;
      stage_read_q  <= '0;
      stage_valid_q <= '0;
      head_stage_q  <= 1'b0;
    end else if (drop_stages) begin
      stage_busy_q  <= '0;
      stage_read_q  <= '0;
      stage_valid_q <= '0;
      head_stage_q  <= 1'b0;
    end else begin
      for (int unsigned s = 0; s < NumStages; s++) begin
        if (head_release && (head_stage_q == s[0])) begin
          stage_busy_q[s]  <= 1'b0;
          stage_read_q[s]  <= 1'b0;
          stage_valid_q[s] <= 1'b0;
        end else begin
          if (fetch_issue && (fetch_word_q == '0) && (fetch_stage_q == s[0])) begin
            stage_busy_q[s] <= 1'b1;
          end
          if (fetch_issue && fetch_last_word && (fetch_stage_q == s[0])) begin
            stage_read_q[s] <= 1'b1;
          end
          if (rsp_record_done && (rsp_record_stage == s[0])) begin
            stage_valid_q[s] <= 1'b1;
          end
        end
      end
      if (head_release) begin
        head_stage_q <= !head_stage_q;
      end
    end
  end

  // Stage contents
  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < NumStages; s++) begin
      if (rsp_record && (read_rsp_tag.stage == s[0])) begin
        if (read_rsp_tag.word == WordW'(REC_WORD_CONTROL)) begin
          stage_record_q[s].fields.index <= read_rsp_data[ControlIndexLsb+:INTERVAL_W];
          stage_record_q[s].fields.capture.pulses_a_m1 <= read_rsp_data[ControlPulsesALsb+:2];
          stage_record_q[s].fields.capture.pulses_b_m1 <= read_rsp_data[ControlPulsesBLsb+:2];
          stage_record_q[s].fields.capture.b_first <= read_rsp_data[ControlBFirstBit];
          stage_record_q[s].fields.capture.stagger <= read_rsp_data[ControlStaggerLsb+:3];
          stage_record_q[s].fields.low_toggle <= read_rsp_data[ControlLowToggleLsb+:3];
          stage_record_q[s].fields.override_count <= read_rsp_data[ControlOverrideCountLsb+:8];
          stage_record_q[s].fields.override_addr <= read_rsp_data[ControlOverrideAddrLsb+:OTP_ADDR_W];
          stage_record_q[s].fields.diag_addr <= read_rsp_data[ControlDiagAddrLsb+:OTP_ADDR_W];
          stage_record_q[s].fields.topup <= '0;
        end
        if (read_rsp_tag.word == WordW'(REC_WORD_TOPUP)) begin
          stage_record_q[s].fields.topup <= '{
              det_patterns: read_rsp_data[TopupDLsb+:TOPUP_D_W],
              channels: read_rsp_data[TopupCLsb+:TOPUP_C_W],
              stream_addr: read_rsp_data[TopupAddrLsb+:OTP_ADDR_W],
              stream_len: read_rsp_data[TopupLenLsb+:TOPUP_LEN_W]
          };
        end
        if (read_rsp_tag.word == WordW'(REC_WORD_SEED)) begin
          stage_record_q[s].seed <= read_rsp_data;
        end
        if (read_rsp_tag.word == WordW'(REC_WORD_SIGNATURE)) begin
          stage_record_q[s].fields.signature <= read_rsp_data;
        end
        if (read_rsp_tag.word == WordW'(REC_WORD_TP)) begin
          stage_record_q[s].fields.tp_word <= read_rsp_data[TP_GROUPS-1:0];
        end
        for (int unsigned n = 0; n < NUM_CHAIN_GROUPS; n++) begin
          if (read_rsp_tag.word == WordW'(REC_WORD_MASK + n)) begin
            stage_record_q[s].mask[n*CHAIN_GROUP_W+:CHAIN_GROUP_W] <= read_rsp_data;
          end
        end
      end
      if (topup_done && (topup_done_stage == s[0])) begin
        stage_last_bit_q[s] <= topup_last_bit;
      end
    end
  end

  // Guard's copy of the top-up word
  // The guard checks the stream against D, C and the length, so it gets its
  // own flops. A stuck bit in the sequencer's copy then shows up as an
  // injection the guard does not expect, or one it misses.
  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < NumStages; s++) begin
      if (rsp_record && (read_rsp_tag.stage == s[0])) begin
        if (read_rsp_tag.word == WordW'(REC_WORD_CONTROL)) begin
          stage_guard_topup_q[s] <= '0;
        end
        if (read_rsp_tag.word == WordW'(REC_WORD_TOPUP)) begin
          stage_guard_topup_q[s] <= '{
              det_patterns: read_rsp_data[TopupDLsb+:TOPUP_D_W],
              channels: read_rsp_data[TopupCLsb+:TOPUP_C_W],
              stream_addr: read_rsp_data[TopupAddrLsb+:OTP_ADDR_W],
              stream_len: read_rsp_data[TopupLenLsb+:TOPUP_LEN_W]
          };
        end
      end
    end
  end

  assign store_seq_record.head_valid = stage_valid_q[head_stage_q];
  always_comb begin
    store_guard_record       = stage_record_q[head_stage_q].fields;
    store_guard_record.topup = stage_guard_topup_q[head_stage_q];
  end

  assign store_seq_record.head = '{
          capture: stage_record_q[head_stage_q].fields.capture,
          low_toggle: stage_record_q[head_stage_q].fields.low_toggle,
          tp_word: stage_record_q[head_stage_q].fields.tp_word,
          det_patterns: stage_record_q[head_stage_q].fields.topup.det_patterns,
          channels: stage_record_q[head_stage_q].fields.topup.channels
      };
  assign store_prpg_seed = stage_record_q[head_stage_q].seed;
  assign store_xmask_base = stage_record_q[head_stage_q].mask;

  // Unload ready, registered toward the sequencer
  // Nothing is staged before the header is checked or after an error. With no
  // run of ours, as in manufacturing mode, nothing needs staging. The ready
  // stays low from the error on, also while no pattern is named, so that a
  // name given after the error never meets a ready left over from before.
  logic unload_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unload_ready_q <= 1'b1;
    end else if (cmd_start || cmd_stop || restart_taken) begin
      unload_ready_q <= cmd_stop;
    end else begin
      unload_ready_q <= !state_error && (state_idle || !seq_store_ctrl.unload_next.valid ||
          (table_enable && table_unload_staged));
    end
  end

  assign store_seq_record.unload_ready = unload_ready_q;

  // Error and status flags
  logic              rsp_dropped;
  logic              header_ok_q;
  logic              bad_header_q;
  logic              uncorrectable_q;
  logic              corrected_q;
  logic              index_error_q;
  logic [CountW-1:0] corrected_count_q;

  assign rsp_dropped = cmd_start || cmd_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_ok_q       <= 1'b0;
      bad_header_q      <= 1'b0;
      uncorrectable_q   <= 1'b0;
      corrected_q       <= 1'b0;
      index_error_q     <= 1'b0;
      corrected_count_q <= '0;
    end else begin
      // Every START clears it, a manufacturing one too, which reads no header
      if (seq_store_ctrl.start) begin
        header_ok_q <= 1'b0;
      end else if (rsp_header && rsp_header_good) begin
        header_ok_q <= 1'b1;
      end

      // A word that meets a start or stop belongs to the dropped run
      bad_header_q    <= (rsp_bad_header || rsp_bad_field || rsp_table_bad) && !rsp_dropped;
      uncorrectable_q <= rsp_uncorrectable && !rsp_dropped;
      index_error_q   <= rsp_index_error && !rsp_dropped;
      corrected_q     <= read_rsp_seen && read_rsp_corrected;

      // Words dropped by a restart or stop were read all the same, so their
      // corrected errors count too
      if (read_rsp_seen && read_rsp_corrected && (corrected_count_q != '1)) begin
        corrected_count_q <= corrected_count_q + 1'b1;
      end
    end
  end

  assign store_guard_status.otp_wait        = read_otp_wait;
  assign store_guard_status.otp_issue       = otp_req;
  assign store_guard_status.header_ok       = header_ok_q;
  assign store_guard_status.bad_header      = bad_header_q;
  assign store_guard_status.uncorrectable   = uncorrectable_q;
  assign store_guard_status.corrected       = corrected_q;
  assign store_guard_status.index_error     = index_error_q;
  assign store_guard_status.corrected_count = corrected_count_q;

  assign store_guard_state                  = state_q;

endmodule
