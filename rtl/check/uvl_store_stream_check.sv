// Stream reader and stream buffer checks
//
// The checker keeps its own queue of the stream reads in flight, each marked
// stale when a flush passes it, and its own copy of the buffer. A word that
// comes back for a read issued since the last flush, clean and with its
// left-over bits at 0, must enter the buffer, and nothing else may. The head
// must always be the oldest word of the copy, so no word is lost, doubled or
// reordered between its read and its pop, and none crosses a flush.
module uvl_store_stream_check
  import uvl_pkg::*;
#(
    parameter int unsigned BIT_INDEX_W = $clog2(OTP_DATA_W),
    parameter int unsigned COUNT_W     = $clog2(STREAM_BUFFER_WORDS + 1)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    stream_start,
    input logic                                    stream_stop,
    input logic                                    stream_flush,
    input logic                                    stream_enable,
    input logic                                    stream_req_valid,
    input logic          [         OTP_ADDR_W-1:0] stream_req_addr,
    input logic                                    stream_req_first,
    input logic                                    stream_req_last,
    input logic                                    stream_req_issue,
    input logic                                    stream_read_flush,
    input logic                                    stream_rsp_valid,
    input logic                                    stream_rsp_uncorrectable,
    input logic          [         OTP_DATA_W-1:0] stream_rsp_data,
    input logic                                    stream_rsp_last,
    input logic          [        BIT_INDEX_W-1:0] stream_rsp_last_bit,
    input logic                                    stream_rsp_drop,
    input logic                                    stream_rsp_bad,
    input logic                                    walk_active_q,
    input logic                                    walk_done_q,
    input logic                                    walk_advance,
    input logic          [         INTERVAL_W-1:0] walk_interval_q,
    input logic          [         INTERVAL_W-1:0] stream_last_index,
    input logic          [         OTP_ADDR_W-1:0] walk_base_q,
    input logic          [        TOPUP_LEN_W-1:0] walk_len_q,
    input logic          [        TOPUP_LEN_W-1:0] walk_left_q,
    input logic          [            COUNT_W-1:0] buffer_count_q,
    input logic          [            COUNT_W-1:0] inflight_q,
    input logic          [STREAM_BUFFER_WORDS-1:0] entry_valid_q,
    input logic                                    buffer_push,
    input logic                                    buffer_pop,
    input decomp_store_t                           decomp_store_pop,
    input store_stream_t                           store_decomp_stream
);

  localparam int unsigned Entries = STREAM_BUFFER_WORDS;
  localparam int unsigned CountW = COUNT_W;
  localparam int unsigned WordW = OTP_DATA_W + 2;
  localparam int unsigned PointerW = $clog2(Entries);

  logic buffer_clear;

  assign buffer_clear = stream_flush || stream_start || stream_stop;

  // Reads in flight, oldest first, 1 while no flush has passed the read
  logic [Entries-1:0] read_fresh_q;
  logic [ CountW-1:0] read_count_q;
  logic               rsp_fresh;

  assign rsp_fresh = read_fresh_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_fresh_q <= '0;
      read_count_q <= '0;
    end else if (stream_read_flush) begin
      read_fresh_q <= '0;
      read_count_q <= '0;
    end else begin
      logic [Entries-1:0] fresh;
      logic [ CountW-1:0] count;
      fresh = read_fresh_q;
      count = read_count_q;
      if (stream_rsp_valid && (count != '0)) begin
        fresh = fresh >> 1;
        count = count - 1'b1;
      end
      if (buffer_clear) begin
        fresh = '0;
      end
      if (stream_req_issue && (count < CountW'(Entries))) begin
        fresh[PointerW'(count)] = 1'b1;
        count                   = count + 1'b1;
      end
      read_fresh_q <= fresh;
      read_count_q <= count;
    end
  end

  // Words that must enter the buffer
  logic leftover_set;
  logic push_expected;

  assign leftover_set = stream_rsp_last && (stream_rsp_last_bit != BIT_INDEX_W'(OTP_DATA_W - 1)) &&
      ((stream_rsp_data >> (stream_rsp_last_bit + 1'b1)) != '0);
  assign push_expected = stream_rsp_valid && rsp_fresh && !buffer_clear &&
      !stream_rsp_uncorrectable && !leftover_set && !stream_read_flush;

  // Copy of the buffer, word, parity and last flag, oldest first
  logic [Entries-1:0][WordW-1:0] copy_q;
  logic [ CountW-1:0]            copy_count_q;
  logic                          copy_pop;
  logic [  WordW-1:0]            head_word;

  assign copy_pop = decomp_store_pop.pop && (copy_count_q != '0) && !buffer_clear;
  assign head_word = {
    store_decomp_stream.data, store_decomp_stream.parity, store_decomp_stream.last
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_count_q <= '0;
    end else if (buffer_clear) begin
      copy_count_q <= '0;
    end else begin
      copy_count_q <= copy_count_q + CountW'(push_expected && (copy_count_q < CountW'(Entries) ||
          copy_pop)) - CountW'(copy_pop);
    end
  end

  always_ff @(posedge clk) begin
    logic [Entries-1:0][WordW-1:0] words;
    logic [ CountW-1:0]            count;
    words = copy_q;
    count = copy_count_q;
    if (copy_pop) begin
      words = words >> WordW;
      count = count - 1'b1;
    end
    if (push_expected && (count < CountW'(Entries))) begin
      words[count] = {stream_rsp_data, ^stream_rsp_data, stream_rsp_last};
    end
    copy_q <= words;
  end

  // Nothing lost or stale
  a_push_exactly_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_push == push_expected);

  a_drop_exactly_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_rsp_valid && !stream_read_flush |-> stream_rsp_drop == (!rsp_fresh || buffer_clear));

  a_bad_exactly_leftover :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_rsp_valid && !stream_rsp_drop && !stream_rsp_uncorrectable |->
      stream_rsp_bad == leftover_set);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) stream_rsp_valid |-> read_count_q != '0);

  // In order and exactly once
  a_head_is_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_decomp_stream.valid == (copy_count_q != '0) &&
      (!store_decomp_stream.valid || head_word == copy_q[0]));

  a_count_tracks_copy :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_count_q == copy_count_q);

  a_inflight_tracks_reads :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q == read_count_q);

  // Occupancy
  a_at_most_four :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_count_q <= CountW'(Entries));

  a_room_for_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({1'b0, buffer_count_q} + {1'b0, inflight_q}) <= (CountW + 1)'(Entries));

  a_valid_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid_q == ((Entries)'((1 << buffer_count_q) - 1)));

  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_push |-> (buffer_count_q < CountW'(Entries)) || buffer_pop);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_clear |=> !store_decomp_stream.valid && (buffer_count_q == '0));

  a_no_read_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_clear || stream_read_flush |-> !stream_req_valid);

  // Head toward the decompressor
  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      decomp_store_pop.pop |-> store_decomp_stream.valid);

  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_decomp_stream.valid && !decomp_store_pop.pop && !buffer_clear |=>
      store_decomp_stream.valid && $stable(
      store_decomp_stream
  ));

  // The walk is done only after a stop or after passing the run's last
  // interval since the last start
  logic walk_done_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_done_expected_q <= 1'b0;
    end else if (stream_start || stream_stop) begin
      walk_done_expected_q <= stream_stop;
    end else if (walk_advance && (walk_interval_q == stream_last_index)) begin
      walk_done_expected_q <= 1'b1;
    end
  end

  a_walk_done :
  assert property (@(posedge clk) disable iff (!rst_n) walk_done_q == walk_done_expected_q);

  // Reads in address order from the stream's base, last on its last word
  a_read_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_req_valid |-> walk_active_q && stream_enable &&
      (stream_req_addr == walk_base_q + OTP_ADDR_W'(walk_len_q - walk_left_q)));

  a_read_first_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_req_valid |-> (stream_req_first == (walk_left_q == walk_len_q)) &&
      (stream_req_last == (walk_left_q == TOPUP_LEN_W'(1))) && (walk_left_q != '0));

endmodule
