// Top-up stream reader and stream buffer of uvl_store
//
// We walk the run's intervals in order, as the table reader does, take the
// stream address and length of each top-up record from the staging buffer and
// read its words in address order into a four-entry buffer. A read leaves only
// while the buffer has room for it on top of every read in flight. The head
// entry is a register toward the decompressor, and a pop shifts the others
// down. A flush empties the buffer and restarts the stream being read at its
// base, and the reads that were in flight are dropped when they come back.
module uvl_store_stream
  import uvl_pkg::*;
#(
    parameter int unsigned BIT_INDEX_W = $clog2(OTP_DATA_W)
) (
    input logic clk,
    input logic rst_n,

    // Run control from uvl_store
    input logic                  stream_start,
    input logic                  stream_stop,
    input logic                  stream_flush,
    input logic                  stream_enable,
    input logic                  stream_status_clear,
    input logic [INTERVAL_W-1:0] stream_first_index,
    input logic [INTERVAL_W-1:0] stream_last_index,

    // Record of stream_interval from the staging buffer
    output logic          [ INTERVAL_W-1:0] stream_interval,
    input  logic                            desc_valid,
    // C is not needed to read the stream
    /* verilator lint_off UNUSEDSIGNAL */
    input  record_topup_t                   desc_topup,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [BIT_INDEX_W-1:0] desc_last_bit,

    // Reads
    output logic                   stream_req_valid,
    output logic [ OTP_ADDR_W-1:0] stream_req_addr,
    output logic                   stream_req_first,
    output logic                   stream_req_last,
    output logic [BIT_INDEX_W-1:0] stream_req_last_bit,
    input  logic                   stream_req_issue,
    input  logic                   stream_read_flush,
    input  logic                   stream_rsp_valid,
    input  logic                   stream_rsp_uncorrectable,
    input  logic [ OTP_DATA_W-1:0] stream_rsp_data,
    input  logic                   stream_rsp_first,
    input  logic                   stream_rsp_last,
    input  logic [ INTERVAL_W-1:0] stream_rsp_interval,
    input  logic [BIT_INDEX_W-1:0] stream_rsp_last_bit,
    output logic                   stream_rsp_drop,
    output logic                   stream_rsp_bad,

    // Decompressor and register file
    input  decomp_store_t  decomp_store_pop,
    output store_stream_t  store_decomp_stream,
    output stream_status_t store_access_stream
);

  localparam int unsigned Entries = STREAM_BUFFER_WORDS;
  localparam int unsigned CountW = $clog2(Entries + 1);
  localparam int unsigned RoomW = CountW + 1;

  typedef struct packed {
    logic [OTP_DATA_W-1:0] data;
    logic                  parity;
    logic                  last;
    logic                  first;
    logic [INTERVAL_W-1:0] interval;
  } entry_t;

  logic buffer_clear;

  assign buffer_clear = stream_flush || stream_start || stream_stop;

  // Walk position
  logic                   walk_active_q;
  logic                   walk_done_q;
  logic [ INTERVAL_W-1:0] walk_interval_q;
  logic [ OTP_ADDR_W-1:0] walk_base_q;
  logic [ OTP_ADDR_W-1:0] walk_addr_q;
  logic [TOPUP_LEN_W-1:0] walk_len_q;
  logic [TOPUP_LEN_W-1:0] walk_left_q;
  logic [BIT_INDEX_W-1:0] walk_last_bit_q;

  logic                   walk_latch;
  logic                   walk_topup;
  logic                   walk_last_issue;
  logic                   walk_advance;
  logic                   walk_rewind;

  assign stream_interval = walk_interval_q;

  // A record without a stream is passed over as soon as it is staged. The
  // walk moves on with the request of a stream's last word, so the next
  // stream starts while the buffer still holds the end of this one, and a
  // flush rewinds only a stream that still has words to request. The record
  // check makes the length of a top-up stream at least 1.
  assign walk_latch      = stream_enable && !walk_active_q && !walk_done_q && desc_valid;
  assign walk_topup      = desc_topup.det_patterns != '0;
  assign walk_last_issue = stream_req_issue && (walk_left_q == TOPUP_LEN_W'(1));
  assign walk_rewind     = stream_flush && walk_active_q;
  assign walk_advance    = (walk_latch && !walk_topup) || walk_last_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q   <= 1'b0;
      walk_done_q     <= 1'b0;
      walk_interval_q <= '0;
      walk_base_q     <= '0;
      walk_addr_q     <= '0;
      walk_len_q      <= '0;
      walk_left_q     <= '0;
      walk_last_bit_q <= '0;
    end else if (stream_start || stream_stop) begin
      walk_active_q   <= 1'b0;
      walk_done_q     <= stream_stop;
      walk_interval_q <= stream_first_index;
    end else if (walk_rewind) begin
      walk_addr_q <= walk_base_q;
      walk_left_q <= walk_len_q;
    end else if (walk_latch && walk_topup) begin
      walk_active_q   <= 1'b1;
      walk_base_q     <= desc_topup.stream_addr;
      walk_addr_q     <= desc_topup.stream_addr;
      walk_len_q      <= desc_topup.stream_len;
      walk_left_q     <= desc_topup.stream_len;
      walk_last_bit_q <= desc_last_bit;
    end else begin
      if (stream_req_issue) begin
        walk_addr_q <= walk_addr_q + 1'b1;
        walk_left_q <= walk_left_q - 1'b1;
      end
      if (walk_advance) begin
        walk_active_q <= 1'b0;
        if (walk_interval_q == stream_last_index) begin
          walk_done_q <= 1'b1;
        end else begin
          walk_interval_q <= walk_interval_q + 1'b1;
        end
      end
    end
  end

  // Room and reads in flight
  // A read counts against the room from its request until its word reaches
  // the buffer or is dropped. After a flush the reads still in flight are
  // counted as stale, and the read engine returns them in order, so the
  // next that many stream words are dropped. A flush of the read engine
  // itself cancels every read in flight.
  logic [CountW-1:0] buffer_count_q;
  logic [CountW-1:0] inflight_q;
  logic [CountW-1:0] stale_q;
  logic [ RoomW-1:0] buffer_claimed;
  logic              buffer_room;

  assign buffer_claimed = RoomW'(buffer_count_q) + RoomW'(inflight_q);
  assign buffer_room = buffer_claimed < RoomW'(Entries);

  assign stream_req_valid = stream_enable && walk_active_q && (walk_left_q != '0) &&
      buffer_room && !buffer_clear && !stream_read_flush;
  assign stream_req_addr = walk_addr_q;
  assign stream_req_first = walk_left_q == walk_len_q;
  assign stream_req_last = walk_left_q == TOPUP_LEN_W'(1);
  assign stream_req_last_bit = walk_last_bit_q;

  logic rsp_stale;

  assign rsp_stale       = stream_rsp_valid && (stale_q != '0);
  assign stream_rsp_drop = stream_rsp_valid && ((stale_q != '0) || buffer_clear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      stale_q    <= '0;
    end else if (stream_read_flush) begin
      inflight_q <= '0;
      stale_q    <= '0;
    end else begin
      inflight_q <= inflight_q + CountW'(stream_req_issue) - CountW'(stream_rsp_valid);
      if (buffer_clear) begin
        stale_q <= inflight_q - CountW'(stream_rsp_valid);
      end else if (rsp_stale) begin
        stale_q <= stale_q - 1'b1;
      end
    end
  end

  // Word checks
  // Bits above the last bit index of a stream's last word must be 0
  logic   [OTP_DATA_W-1:0] rsp_leftover_mask;
  logic                    rsp_keep;
  logic                    buffer_push;
  entry_t                  push_entry;

  always_comb begin
    for (int unsigned b = 0; b < OTP_DATA_W; b++) begin
      rsp_leftover_mask[b] = BIT_INDEX_W'(b) > stream_rsp_last_bit;
    end
  end

  assign rsp_keep = stream_rsp_valid && !stream_rsp_drop && !stream_rsp_uncorrectable;
  assign stream_rsp_bad = rsp_keep && stream_rsp_last &&
      ((stream_rsp_data & rsp_leftover_mask) != '0);
  assign buffer_push = rsp_keep && !stream_rsp_bad && !stream_read_flush;

  assign push_entry = '{
          data: stream_rsp_data,
          parity: ^stream_rsp_data,
          last: stream_rsp_last,
          first: stream_rsp_first,
          interval: stream_rsp_interval
      };

  // Buffer
  // Entry 0 is the head. A pop shifts every entry down by one, and a push
  // goes into the first entry left free after the shift.
  entry_t [Entries-1:0] entry_q;
  logic   [Entries-1:0] entry_valid_q;
  logic                 buffer_pop;
  entry_t [Entries-1:0] shifted_entry;
  logic   [Entries-1:0] shifted_valid;
  logic   [Entries-1:0] entry_write;

  assign buffer_pop = decomp_store_pop.pop && entry_valid_q[0] && !buffer_clear;

  always_comb begin
    for (int unsigned k = 0; k < Entries; k++) begin
      if (buffer_pop) begin
        shifted_entry[k] = (k + 1 < Entries) ? entry_q[(k+1)%Entries] : entry_q[k];
        shifted_valid[k] = (k + 1 < Entries) ? entry_valid_q[(k+1)%Entries] : 1'b0;
      end else begin
        shifted_entry[k] = entry_q[k];
        shifted_valid[k] = entry_valid_q[k];
      end
    end
    for (int unsigned k = 0; k < Entries; k++) begin
      entry_write[k] = buffer_push && !shifted_valid[k] &&
          ((k == 0) || shifted_valid[(k+Entries-1)%Entries]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q  <= '0;
      buffer_count_q <= '0;
    end else if (buffer_clear) begin
      entry_valid_q  <= '0;
      buffer_count_q <= '0;
    end else begin
      entry_valid_q  <= shifted_valid | entry_write;
      buffer_count_q <= buffer_count_q + CountW'(buffer_push) - CountW'(buffer_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < Entries; k++) begin
      if (entry_write[k]) begin
        entry_q[k] <= push_entry;
      end else if (buffer_pop) begin
        entry_q[k] <= shifted_entry[k];
      end
    end
  end

  assign store_decomp_stream.valid  = entry_valid_q[0];
  assign store_decomp_stream.data   = entry_q[0].data;
  assign store_decomp_stream.parity = entry_q[0].parity;
  assign store_decomp_stream.last   = entry_q[0].last;

  // Stream status
  // The first word of a stream starts the count again, so a retry or a
  // re-run shows its own stream from 1. A flush leaves the status as it was.
  logic                  status_active_q;
  logic [INTERVAL_W-1:0] status_interval_q;
  logic [          15:0] status_words_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_active_q   <= 1'b0;
      status_interval_q <= '0;
      status_words_q    <= '0;
    end else if (stream_status_clear) begin
      status_active_q   <= 1'b0;
      status_interval_q <= '0;
      status_words_q    <= '0;
    end else if (buffer_pop) begin
      status_active_q <= !entry_q[0].last;
      if (entry_q[0].first) begin
        status_interval_q <= entry_q[0].interval;
        status_words_q    <= 16'd1;
      end else begin
        status_words_q <= status_words_q + 1'b1;
      end
    end
  end

  assign store_access_stream.active   = status_active_q;
  assign store_access_stream.interval = status_interval_q;
  assign store_access_stream.words    = status_words_q;

endmodule
