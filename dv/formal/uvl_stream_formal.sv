// Stream path proof wrapper: read engine, stream buffer and unpacker
//
// The OTP, the store's other reads, its errors and commands, the record
// descriptors and the sequencer's steps are free inputs. The wrapper keeps
// its own list of the stream reads in flight, marked stale by a flush, and
// from it the words that must enter the buffer. The solver picks any one of
// them (watch_choose). That word must be popped once every word read before
// it has been, and every slice that the unpacker injects from it must carry
// its bits in order, so every word is handed out and injected exactly once
// and in order between flushes.
// The assertions after the properties are the invariants that k-induction at
// depth 8 needs. The sequencer's part is assumed: it steps only while the
// unpacker holds bits, and keeps C while a word is being taken apart.
module uvl_stream_formal
  import uvl_pkg::*;
(
    input logic clk,
    input logic rst_release,

    // OTP
    input logic                   otp_rvalid,
    input logic [ OTP_DATA_W-1:0] otp_rdata,
    input logic [OTP_CHECK_W-1:0] otp_rcheck,
    input logic                   otp_rerror,

    // Store side
    input logic                           store_start,
    input logic                           store_stop,
    input logic                           store_flush,
    input logic                           store_enable,
    input logic                           store_error,
    input logic                           store_other_req,
    input logic          [INTERVAL_W-1:0] store_first_index,
    input logic          [INTERVAL_W-1:0] store_last_index,
    input logic                           desc_valid,
    input record_topup_t                  desc_topup,
    input logic          [           5:0] desc_last_bit,

    // Sequencer side
    input logic                 seq_step,
    input logic                 seq_last,
    input logic [TOPUP_C_W-1:0] seq_channels,

    // Picks the word that the proof follows
    input logic watch_choose
);

  localparam int unsigned BitIndexW = $clog2(OTP_DATA_W);
  localparam int unsigned InFlight = STREAM_BUFFER_WORDS;
  localparam int unsigned InFlightW = $clog2(InFlight + 1);
  localparam int unsigned OffsetW = BitIndexW + 1;

  typedef struct packed {
    logic                  stream;
    logic                  first;
    logic                  last;
    logic [INTERVAL_W-1:0] interval;
    logic [BitIndexW-1:0]  last_bit;
  } tag_t;

  // Reset, released once
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    rst_n  <= rst_n || rst_release;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // The sequencer flushes the buffer and the unpacker together, with every
  // start, restart and stop of the store
  logic flush;

  assign flush = store_flush || store_start || store_stop;

  // Read engine
  logic                  read_req_valid;
  logic [OTP_ADDR_W-1:0] read_req_addr;
  tag_t                  read_req_tag;
  logic                  read_req_ready;
  logic                  read_flush;
  logic                  read_rsp_valid;
  logic                  read_rsp_seen;
  logic [OTP_DATA_W-1:0] read_rsp_data;
  tag_t                  read_rsp_tag;
  logic                  read_rsp_corrected;
  logic                  read_rsp_uncorrectable;
  logic                  otp_req;
  logic [OTP_ADDR_W-1:0] otp_addr;
  logic                  otp_wait;

  uvl_store_read #(
      .TAG_W($bits(tag_t))
  ) u_read (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .client_req_valid        (read_req_valid),
      .client_req_addr         (read_req_addr),
      .client_req_tag          (read_req_tag),
      .client_req_ready        (read_req_ready),
      .client_flush            (read_flush),
      .client_rsp_valid        (read_rsp_valid),
      .client_rsp_seen         (read_rsp_seen),
      .client_rsp_data         (read_rsp_data),
      .client_rsp_tag          (read_rsp_tag),
      .client_rsp_corrected    (read_rsp_corrected),
      .client_rsp_uncorrectable(read_rsp_uncorrectable),
      .otp_req                 (otp_req),
      .otp_addr                (otp_addr),
      .otp_rvalid              (otp_rvalid),
      .otp_rdata               (otp_rdata),
      .otp_rcheck              (otp_rcheck),
      .otp_rerror              (otp_rerror),
      .otp_wait                (otp_wait)
  );

  // Stream reader and buffer, arbitrated as in uvl_store: a stream word goes
  // ahead of any other read
  logic                            stream_req_valid;
  logic           [OTP_ADDR_W-1:0] stream_req_addr;
  logic                            stream_req_first;
  logic                            stream_req_last;
  logic           [ BitIndexW-1:0] stream_req_last_bit;
  logic                            stream_req_issue;
  logic                            stream_rsp_valid;
  logic                            stream_rsp_drop;
  logic                            stream_rsp_bad;
  logic           [INTERVAL_W-1:0] stream_interval;
  decomp_store_t                   decomp_store_pop;
  store_stream_t                   store_decomp_stream;
  stream_status_t                  store_access_stream;
  logic                            rsp_error;

  assign stream_rsp_valid = read_rsp_valid && read_rsp_tag.stream;
  assign rsp_error = (read_rsp_valid && read_rsp_uncorrectable && !stream_rsp_drop) ||
      stream_rsp_bad;
  assign read_flush = store_start || store_stop || store_error || rsp_error;
  assign stream_req_issue = stream_req_valid && read_req_ready && !read_flush;
  assign read_req_valid = (stream_req_valid || store_other_req) && !read_flush;
  assign read_req_addr = stream_req_valid ? stream_req_addr : '0;

  always_comb begin
    read_req_tag = '0;
    if (stream_req_valid) begin
      read_req_tag = '{
          stream: 1'b1,
          first: stream_req_first,
          last: stream_req_last,
          interval: stream_interval,
          last_bit: stream_req_last_bit
      };
    end
  end

  uvl_store_stream #(
      .BIT_INDEX_W(BitIndexW)
  ) u_stream (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .stream_start            (store_start),
      .stream_stop             (store_stop),
      .stream_flush            (flush),
      .stream_enable           (store_enable),
      .stream_status_clear     (store_start),
      .stream_first_index      (store_first_index),
      .stream_last_index       (store_last_index),
      .stream_interval         (stream_interval),
      .desc_valid              (desc_valid),
      .desc_topup              (desc_topup),
      .desc_last_bit           (desc_last_bit),
      .stream_req_valid        (stream_req_valid),
      .stream_req_addr         (stream_req_addr),
      .stream_req_first        (stream_req_first),
      .stream_req_last         (stream_req_last),
      .stream_req_last_bit     (stream_req_last_bit),
      .stream_req_issue        (stream_req_issue),
      .stream_read_flush       (read_flush),
      .stream_rsp_valid        (stream_rsp_valid),
      .stream_rsp_uncorrectable(read_rsp_uncorrectable),
      .stream_rsp_data         (read_rsp_data),
      .stream_rsp_first        (read_rsp_tag.first),
      .stream_rsp_last         (read_rsp_tag.last),
      .stream_rsp_interval     (read_rsp_tag.interval),
      .stream_rsp_last_bit     (read_rsp_tag.last_bit),
      .stream_rsp_drop         (stream_rsp_drop),
      .stream_rsp_bad          (stream_rsp_bad),
      .decomp_store_pop        (decomp_store_pop),
      .store_decomp_stream     (store_decomp_stream),
      .store_access_stream     (store_access_stream)
  );

  // Unpacker
  seq_decomp_t   seq_decomp_ctrl;
  decomp_seq_t   decomp_seq_ready;
  decomp_guard_t decomp_guard_stream;
  decomp_prpg_t  decomp_prpg_inject;

  assign seq_decomp_ctrl = '{
          sample : 1'b0,
          stream_step: seq_step,
          stream_last: seq_last,
          channels: seq_channels,
          flush: flush
      };

  uvl_decomp u_decomp (
      .clk                (clk),
      .rst_n              (rst_n),
      .tester_si          ('0),
      .seq_decomp_ctrl    (seq_decomp_ctrl),
      .store_decomp_stream(store_decomp_stream),
      .decomp_store_pop   (decomp_store_pop),
      .decomp_seq_ready   (decomp_seq_ready),
      .decomp_guard_stream(decomp_guard_stream),
      .decomp_prpg_inject (decomp_prpg_inject)
  );

  // Stream reads in flight, oldest first, 1 while no flush has passed
  logic [ InFlight-1:0] fresh_q;
  logic [InFlightW-1:0] fresh_count_q;

  always_ff @(posedge clk) begin
    logic [ InFlight-1:0] fresh;
    logic [InFlightW-1:0] count;
    fresh = fresh_q;
    count = fresh_count_q;
    if (stream_rsp_valid && (count != '0)) begin
      fresh = fresh >> 1;
      count = count - 1'b1;
    end
    if (flush) begin
      fresh = '0;
    end
    if (stream_req_issue && (count != InFlightW'(InFlight))) begin
      fresh[count] = 1'b1;
      count        = count + 1'b1;
    end
    if (!rst_n || read_flush) begin
      fresh_q       <= '0;
      fresh_count_q <= '0;
    end else begin
      fresh_q       <= fresh;
      fresh_count_q <= count;
    end
  end

  // Words that must enter the buffer: fresh, clean, with no left-over bit set
  logic                  leftover_set;
  logic                  accept_expected;
  logic [OTP_DATA_W-1:0] leftover_mask;

  always_comb begin
    for (int unsigned b = 0; b < OTP_DATA_W; b++) begin
      leftover_mask[b] = b > read_rsp_tag.last_bit;
    end
  end

  assign leftover_set = read_rsp_tag.last && ((read_rsp_data & leftover_mask) != '0);
  assign accept_expected = stream_rsp_valid && fresh_q[0] && !flush && !read_rsp_uncorrectable &&
      !leftover_set && !store_start && !store_stop && !store_error;

  // Words in the buffer, and the watched word: where it is in the buffer,
  // then in the unpacker
  logic [ InFlightW-1:0] count_q;
  logic                  watch_buffer_q;
  logic [ InFlightW-1:0] watch_ahead_q;
  logic                  watch_held_q;
  logic [OTP_DATA_W-1:0] watch_data_q;
  logic                  watch_last_q;
  logic                  pop_taken;
  logic                  watch_take;
  logic                  watch_pop;

  assign pop_taken  = decomp_store_pop.pop;
  assign watch_take = accept_expected && watch_choose && !watch_buffer_q && !watch_held_q;
  assign watch_pop  = pop_taken && watch_buffer_q && (watch_ahead_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + InFlightW'(accept_expected) - InFlightW'(pop_taken);
    end
  end

  // Unpacker model: the word held and the bits taken from it
  logic               hold_q;
  logic [OffsetW-1:0] hold_offset_q;
  logic               hold_last_q;
  logic [OffsetW-1:0] slice_width;
  logic               step_taken;
  logic               hold_spent;
  logic               hold_leave;

  always_comb begin
    case (seq_channels)
      TOPUP_C_W'(2): slice_width = OffsetW'(2);
      TOPUP_C_W'(4): slice_width = OffsetW'(4);
      TOPUP_C_W'(8): slice_width = OffsetW'(8);
      default:       slice_width = OffsetW'(1);
    endcase
  end

  assign step_taken = seq_step && hold_q && !flush;
  assign hold_spent = (hold_offset_q + slice_width) >= OffsetW'(OTP_DATA_W);
  assign hold_leave = step_taken && (seq_last || (hold_spent && !hold_last_q));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      hold_q <= 1'b0;
    end else if (pop_taken) begin
      hold_q        <= 1'b1;
      hold_offset_q <= '0;
      hold_last_q   <= store_decomp_stream.last;
    end else if (step_taken) begin
      hold_offset_q <= hold_offset_q + slice_width;
      if (hold_leave) begin
        hold_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      watch_buffer_q <= 1'b0;
      watch_held_q   <= 1'b0;
    end else begin
      if (watch_take) begin
        watch_buffer_q <= 1'b1;
        watch_ahead_q  <= count_q - InFlightW'(pop_taken);
        watch_data_q   <= read_rsp_data;
        watch_last_q   <= read_rsp_tag.last;
      end else if (watch_pop) begin
        watch_buffer_q <= 1'b0;
        watch_held_q   <= 1'b1;
      end else if (pop_taken && watch_buffer_q) begin
        watch_ahead_q <= watch_ahead_q - 1'b1;
      end
      if (watch_held_q && hold_leave) begin
        watch_held_q <= 1'b0;
      end
    end
  end

  // Expected channels of the next injection when the step is the watched
  // word's
  logic                    expect_valid_q;
  logic [NUM_CHANNELS-1:0] expect_channels_q;
  logic                    step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid_q <= 1'b0;
      step_q         <= 1'b0;
    end else begin
      expect_valid_q <= step_taken && watch_held_q;
      step_q         <= step_taken;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        expect_channels_q[c] <= (OffsetW'(c) < slice_width) &&
            watch_data_q[BitIndexW'(hold_offset_q+OffsetW'(c))];
      end
    end
  end

  // Sequencer: a step only while the unpacker holds bits of its word, the
  // last-slot mark only on a step, a legal C that stays while a word is
  // being taken apart
  always_comb begin
    if (rst_n) begin
      assume (!seq_last || seq_step);
      assume (!seq_step || flush || (hold_q && (hold_offset_q < OffsetW'(OTP_DATA_W))));
      assume (seq_channels inside {4'd1, 4'd2, 4'd4, 4'd8});
    end
  end

  logic [TOPUP_C_W-1:0] channels_q;

  always_ff @(posedge clk) begin
    channels_q <= seq_channels;
  end

  always_comb begin
    if (rst_n && hold_q && (hold_offset_q != '0)) begin
      assume (seq_channels == channels_q);
    end
  end

  // Properties
  logic [NUM_CHANNELS-1:0] inject_channels;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      inject_channels[c] = decomp_prpg_inject.inject[INJECT_STRIDE*c];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Every word popped was read, and the watched one is popped when every
      // word read before it has been, with its parity and last flag
      if (pop_taken) begin
        assert (count_q != '0);
      end
      if (watch_pop) begin
        assert (store_decomp_stream.data == watch_data_q);
        assert (store_decomp_stream.parity == ^watch_data_q);
        assert (store_decomp_stream.last == watch_last_q);
      end

      // A word is taken only once the one before has been left
      if (pop_taken) begin
        assert (!hold_q);
      end
      assert (u_decomp.word_valid_q == hold_q);

      // Every step injects once, and the watched word's slices in order
      if (decomp_prpg_inject.valid) begin
        assert (step_q);
      end
      if (step_q && !flush) begin
        assert (decomp_prpg_inject.valid);
      end
      if (expect_valid_q && !flush) begin
        assert (inject_channels == expect_channels_q);
      end
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        assert (decomp_prpg_inject.inject[INJECT_STRIDE*c+INJECT_OFFSET] == inject_channels[c]);
      end

      // The buffer holds exactly the words read and not popped, at most four,
      // and counts every stream read in flight against its room
      assert (u_stream.buffer_count_q == count_q);
      assert (count_q <= InFlightW'(STREAM_BUFFER_WORDS));
      assert (({1'b0, count_q} + {1'b0, fresh_count_q}) <= (InFlightW + 1)'(STREAM_BUFFER_WORDS));
      assert (u_stream.inflight_q == fresh_count_q);
    end
  end

  // Invariants that make the properties inductive: the reads in flight
  // where the read engine holds them, the watched word where the buffer or
  // the unpacker holds it
  logic [InFlightW-1:0] engine_count;
  logic [InFlightW-1:0] stale_count;
  tag_t                 outstanding_tag;
  tag_t                 stage1_tag;
  tag_t                 stage2_tag;

  assign outstanding_tag = u_read.read_tag_q;
  assign stage1_tag = u_read.u_secded.s1_tag_q;
  assign stage2_tag = u_read.u_secded.s2_tag_q;
  assign engine_count = InFlightW'(u_read.read_outstanding_q && !u_read.read_discard_q &&
      outstanding_tag.stream) + InFlightW'(u_read.u_secded.s1_valid_q && stage1_tag.stream) +
      InFlightW'(u_read.u_secded.s2_valid_q && stage2_tag.stream);

  always_comb begin
    stale_count = '0;
    for (int unsigned k = 0; k < InFlight; k++) begin
      if ((InFlightW'(k) < fresh_count_q) && !fresh_q[k]) begin
        stale_count = stale_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (engine_count == fresh_count_q);
      assert (u_stream.stale_q == stale_count);
      for (int unsigned k = 0; k + 1 < InFlight; k++) begin
        if (fresh_q[k] && (InFlightW'(k + 1) < fresh_count_q)) begin
          assert (fresh_q[k+1]);
        end
      end
      for (int unsigned k = 0; k < InFlight; k++) begin
        if (InFlightW'(k) >= fresh_count_q) begin
          assert (!fresh_q[k]);
        end
        assert (u_stream.entry_valid_q[k] == (InFlightW'(k) < count_q));
      end

      if (watch_buffer_q) begin
        assert (!watch_held_q);
        assert (watch_ahead_q < count_q);
        assert (u_stream.entry_q[watch_ahead_q[1:0]].data == watch_data_q);
        assert (u_stream.entry_q[watch_ahead_q[1:0]].parity == ^watch_data_q);
        assert (u_stream.entry_q[watch_ahead_q[1:0]].last == watch_last_q);
      end
      if (hold_q) begin
        assert (u_decomp.word_pointer_q == hold_offset_q);
        assert (u_decomp.word_last_q == hold_last_q);
        assert (hold_offset_q <= OffsetW'(OTP_DATA_W));
        assert ((hold_offset_q & (slice_width - 1'b1)) == '0);
      end
      if (watch_held_q) begin
        assert (hold_q);
        assert (hold_last_q == watch_last_q);
        assert (u_decomp.word_data_q == (watch_data_q >> hold_offset_q));
        assert (u_decomp.word_parity_q == ^watch_data_q);
      end
      assert (u_decomp.decomp_valid_q == step_q);
      if (expect_valid_q) begin
        assert (u_decomp.decomp_channel_q == expect_channels_q);
      end
    end
  end

endmodule
