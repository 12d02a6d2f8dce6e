// Decompressor: tester channel and stream injection into the ring generator
//
// In manufacturing mode the channel register samples tester_si once per slot.
// In a deterministic top-up slot it takes the next C bits of the stream word
// held by the unpacker, which pops the stream buffer's head whenever it holds
// no word. Either way the register enters the ring on bits 8c and 8c+4 in the
// cycle after the load, which is the cycle of the ring step.
module uvl_decomp
  import uvl_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic          [NUM_CHANNELS-1:0] tester_si,
    input  seq_decomp_t                      seq_decomp_ctrl,
    input  store_stream_t                    store_decomp_stream,
    output decomp_store_t                    decomp_store_pop,
    output decomp_seq_t                      decomp_seq_ready,
    output decomp_guard_t                    decomp_guard_stream,
    output decomp_prpg_t                     decomp_prpg_inject
);

  localparam int unsigned WORD_W = OTP_DATA_W;
  localparam int unsigned POINTER_W = $clog2(WORD_W) + 1;

  // Slice width and channel mask of C
  logic [   POINTER_W-1:0] slice_width;
  logic [NUM_CHANNELS-1:0] slice_mask;

  always_comb begin
    case (seq_decomp_ctrl.channels)
      TOPUP_C_W'(1): begin
        slice_width = POINTER_W'(1);
        slice_mask  = NUM_CHANNELS'(8'h01);
      end
      TOPUP_C_W'(2): begin
        slice_width = POINTER_W'(2);
        slice_mask  = NUM_CHANNELS'(8'h03);
      end
      TOPUP_C_W'(4): begin
        slice_width = POINTER_W'(4);
        slice_mask  = NUM_CHANNELS'(8'h0F);
      end
      TOPUP_C_W'(8): begin
        slice_width = POINTER_W'(8);
        slice_mask  = NUM_CHANNELS'(8'hFF);
      end
      default: begin
        slice_width = '0;
        slice_mask  = '0;
      end
    endcase
  end

  // Unpacker word
  // We shift the word down by C at every step instead of indexing it with
  // the pointer, so a slice is always bits [C-1:0] and costs one 4-way mux
  // per word bit. The pointer counts the bits taken.
  logic                 word_valid_q;
  logic [   WORD_W-1:0] word_data_q;
  logic                 word_parity_q;
  logic                 word_last_q;
  logic [POINTER_W-1:0] word_pointer_q;
  logic                 word_take;
  logic                 word_step;
  logic                 word_bits;
  logic [POINTER_W-1:0] word_pointer_next;
  logic                 word_spent;
  logic                 word_leave;
  logic [   WORD_W-1:0] word_data_shifted;

  assign word_take = !word_valid_q && store_decomp_stream.valid && !seq_decomp_ctrl.flush;
  assign word_step = seq_decomp_ctrl.stream_step && word_valid_q && !seq_decomp_ctrl.flush;
  assign word_bits = !word_pointer_q[POINTER_W-1];
  assign word_pointer_next = word_pointer_q + slice_width;
  assign word_spent = word_pointer_next[POINTER_W-1];

  // A word is left after its last slice, and the stream's last word at the
  // last slot whatever is left in it. A last word that runs out before that
  // slot is kept with no bits, so the next stream's first word stays in the
  // buffer and the unpacker is not ready until the flush.
  assign word_leave = word_step && (seq_decomp_ctrl.stream_last || (word_spent && !word_last_q));

  always_comb begin
    case (seq_decomp_ctrl.channels)
      TOPUP_C_W'(1): word_data_shifted = word_data_q >> 1;
      TOPUP_C_W'(2): word_data_shifted = word_data_q >> 2;
      TOPUP_C_W'(4): word_data_shifted = word_data_q >> 4;
      TOPUP_C_W'(8): word_data_shifted = word_data_q >> 8;
      default:       word_data_shifted = word_data_q;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q   <= 1'b0;
      word_pointer_q <= '0;
    end else if (seq_decomp_ctrl.flush || word_leave) begin
      word_valid_q   <= 1'b0;
      word_pointer_q <= '0;
    end else if (word_take) begin
      word_valid_q   <= 1'b1;
      word_pointer_q <= '0;
    end else if (word_step) begin
      word_pointer_q <= word_spent ? POINTER_W'(WORD_W) : word_pointer_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_data_q   <= '0;
      word_parity_q <= 1'b0;
      word_last_q   <= 1'b0;
    end else if (word_take) begin
      word_data_q   <= store_decomp_stream.data;
      word_parity_q <= store_decomp_stream.parity;
      word_last_q   <= store_decomp_stream.last;
    end else if (word_step) begin
      word_data_q <= word_data_shifted;
    end
  end

  assign decomp_store_pop.pop = word_take;

  // Readiness
  // A slot decision can come while the step of the slot before it is still
  // in the sequencer's pipeline, so ready asks for two slices, or one slice
  // and a next word of the same stream in the buffer. One slice of the last
  // word is enough, because that slice can only be the last slot's.
  logic                 ready_q;
  logic                 ready_valid_next;
  logic [POINTER_W-1:0] ready_pointer_next;
  logic                 ready_last_next;
  logic                 ready_head_next;
  logic [POINTER_W-1:0] ready_left_next;
  logic                 ready_one_next;
  logic                 ready_two_next;

  always_comb begin
    ready_valid_next   = word_valid_q;
    ready_pointer_next = word_pointer_q;
    ready_last_next    = word_last_q;
    ready_head_next    = store_decomp_stream.valid;
    if (seq_decomp_ctrl.flush || word_leave) begin
      ready_valid_next = 1'b0;
    end else if (word_take) begin
      ready_valid_next   = 1'b1;
      ready_pointer_next = '0;
      ready_last_next    = store_decomp_stream.last;
      ready_head_next    = 1'b0;
    end else if (word_step) begin
      ready_pointer_next = word_spent ? POINTER_W'(WORD_W) : word_pointer_next;
    end
  end

  assign ready_left_next = POINTER_W'(WORD_W) - ready_pointer_next;
  assign ready_one_next  = ready_valid_next && (slice_width != '0)
      && (ready_left_next >= slice_width);
  assign ready_two_next = ready_one_next && (ready_left_next >= (slice_width << 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_two_next || (ready_one_next && (ready_last_next || ready_head_next));
    end
  end

  assign decomp_seq_ready.ready = ready_q;

  // Channel register, loaded once per manufacturing slot or deterministic slot
  logic [NUM_CHANNELS-1:0] decomp_channel_q;
  logic                    decomp_valid_q;
  logic                    done_q;
  logic                    done_parity_q;
  logic                    done_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decomp_channel_q <= '0;
    end else if (seq_decomp_ctrl.sample) begin
      decomp_channel_q <= tester_si;
    end else if (word_step) begin
      decomp_channel_q <= word_data_q[NUM_CHANNELS-1:0] & slice_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decomp_valid_q <= 1'b0;
      done_q         <= 1'b0;
      done_parity_q  <= 1'b0;
      done_last_q    <= 1'b0;
    end else begin
      decomp_valid_q <= seq_decomp_ctrl.sample || word_step;
      done_q         <= word_step && word_bits && (seq_decomp_ctrl.stream_last || word_spent);
      if (word_step) begin
        done_parity_q <= word_parity_q;
        done_last_q   <= word_last_q;
      end
    end
  end

  // A slice loaded just before a flush is never injected, so the flush cycle
  // of an exit, where the ring no longer steps, carries no injection either
  always_comb begin
    decomp_prpg_inject       = '0;
    decomp_prpg_inject.valid = decomp_valid_q && !seq_decomp_ctrl.flush;
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      decomp_prpg_inject.inject[INJECT_STRIDE*channel]               = decomp_channel_q[channel];
      decomp_prpg_inject.inject[INJECT_STRIDE*channel+INJECT_OFFSET] = decomp_channel_q[channel];
    end
  end

  always_comb begin
    decomp_guard_stream           = '0;
    decomp_guard_stream.word_done = done_q && !seq_decomp_ctrl.flush;
    decomp_guard_stream.parity    = done_parity_q;
    decomp_guard_stream.last      = done_last_q;
    decomp_guard_stream.flush     = seq_decomp_ctrl.flush;
  end

endmodule
