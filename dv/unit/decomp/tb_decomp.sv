// Decompressor unit testbench
//
// The decompressor drives the real ring generator on the manufacturing slot
// schedule: tester_si sampled one edge after the slot start and the ring step
// one edge later. The model follows the specification's manufacturing rule,
// R' = x * R + inject mod p(x) with channel c on ring bits 8c and 8c+4, and
// the chains take the phase shift of the new ring. The stream cases drive
// stream steps on the sequencer's slot timing from a four-word buffer model,
// and the model takes slot s from stream bits s*C to s*C+C-1.
// TestCase keeps one case (manufacturing, stream_channels, stream_slow,
// stream_last, stream_run_out, stream_flush), or every case when empty.
module tb_decomp #(
    parameter string TestCase = ""
);
  import uvl_pkg::*;

  bind uvl_decomp uvl_decomp_check u_decomp_check (.*);
  bind uvl_prpg uvl_prpg_check u_prpg_check (.*);

  /* verilator lint_off BLKSEQ */

  localparam int unsigned ClkHalfPeriod = 1562;
  localparam int unsigned WatchdogCycles = 100_000;
  localparam int unsigned Slots = 4000;
  localparam logic [64:0] PFull = 65'h1_B000_0000_0000_0001;

  logic                             clk;
  logic                             rst_n;
  int unsigned                      seed;
  int unsigned                      error_count;
  int unsigned                      cycle_count;
  int unsigned                      step_count;
  int unsigned                      warmup_first_step;

  logic          [NUM_CHANNELS-1:0] tester_si;
  logic                             seq_decomp_sample;
  seq_decomp_t                      seq_decomp_ctrl;
  store_stream_t                    store_decomp_stream;
  decomp_store_t                    decomp_store_pop;
  decomp_seq_t                      decomp_seq_ready;
  decomp_guard_t                    decomp_guard_stream;
  seq_prpg_t                        seq_prpg_ctrl;
  logic          [      RING_W-1:0] store_prpg_seed;
  decomp_prpg_t                     decomp_prpg_inject;
  logic          [  NUM_CHAINS-1:0] chain_si;
  prpg_guard_t                      prpg_guard_parity;

  initial begin
    clk = 1'b0;
    forever #(ClkHalfPeriod) clk = ~clk;
  end

  initial cycle_count = 0;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WatchdogCycles) begin
      $display("FAIL: cycle watchdog after %0d cycles", cycle_count);
      $fatal(1);
    end
  end

  // The stream driver owns every field but sample
  seq_decomp_t stream_ctrl;

  always_comb begin
    seq_decomp_ctrl        = stream_ctrl;
    seq_decomp_ctrl.sample = seq_decomp_sample;
  end

  uvl_decomp u_decomp (
      .clk                (clk),
      .rst_n              (rst_n),
      .tester_si          (tester_si),
      .seq_decomp_ctrl    (seq_decomp_ctrl),
      .store_decomp_stream(store_decomp_stream),
      .decomp_store_pop   (decomp_store_pop),
      .decomp_seq_ready   (decomp_seq_ready),
      .decomp_guard_stream(decomp_guard_stream),
      .decomp_prpg_inject (decomp_prpg_inject)
  );

  uvl_prpg u_prpg (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_prpg_ctrl     (seq_prpg_ctrl),
      .store_prpg_seed   (store_prpg_seed),
      .decomp_prpg_inject(decomp_prpg_inject),
      .chain_si          (chain_si),
      .prpg_guard_parity (prpg_guard_parity)
  );

  task automatic report_error(input string message);
    error_count++;
    $display("ERROR at cycle %0d: %s", cycle_count, message);
    if (error_count > 20) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endtask

  // Multiply by x modulo p(x), by long division
  function automatic logic [63:0] times_x(input logic [63:0] a);
    logic [64:0] product;
    product = {a, 1'b0};
    if (product[64]) product ^= PFull;
    return product[63:0];
  endfunction

  function automatic logic [NUM_CHAINS-1:0] phase_shift(input logic [63:0] ring);
    logic [NUM_CHAINS-1:0] result;
    for (int j = 0; j < NUM_CHAINS; j++) begin
      result[j] = ring[uvl_table_pkg::PS_TAP_TABLE[j][0]]
                ^ ring[uvl_table_pkg::PS_TAP_TABLE[j][1]]
                ^ ring[uvl_table_pkg::PS_TAP_TABLE[j][2]];
    end
    return result;
  endfunction

  function automatic logic [63:0] channels_to_ring(input logic [NUM_CHANNELS-1:0] channels);
    logic [63:0] result;
    result = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      result[8*c]   = channels[c];
      result[8*c+4] = channels[c];
    end
    return result;
  endfunction

  // Stream source and buffer model: words enter a four-word buffer after
  // random delays, in order, and leave it on a pop
  typedef struct packed {
    logic [63:0] data;
    logic        parity;
    logic        last;
  } word_t;

  word_t source_q          [$];
  word_t buffer_q          [$];
  int    source_delay_max;
  int    source_delay_left;
  int    pop_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_q.delete();
      buffer_q.delete();
      source_delay_left = 0;
      store_decomp_stream <= '0;
    end else begin
      if (stream_ctrl.flush) begin
        source_q.delete();
        buffer_q.delete();
        if (decomp_store_pop.pop) report_error("pop in a flush cycle");
      end else begin
        if (decomp_store_pop.pop) begin
          pop_count++;
          if (buffer_q.size() == 0) report_error("pop of an empty buffer");
          else void'(buffer_q.pop_front());
        end
        if (buffer_q.size() < STREAM_BUFFER_WORDS && source_q.size() > 0) begin
          if (source_delay_left > 0) source_delay_left--;
          else begin
            buffer_q.push_back(source_q.pop_front());
            source_delay_left = $urandom_range(0, source_delay_max);
          end
        end
      end
      if (buffer_q.size() > 0) begin
        store_decomp_stream.valid  <= 1'b1;
        store_decomp_stream.data   <= buffer_q[0].data;
        store_decomp_stream.parity <= buffer_q[0].parity;
        store_decomp_stream.last   <= buffer_q[0].last;
      end else begin
        store_decomp_stream <= '0;
      end
    end
  end

  // Expected slices: the words of every queued stream in order, and the bit
  // position in the first. A last word whose bits ran out without the last
  // slot is kept.
  logic  [NUM_CHANNELS-1:0] model_channels_stream;
  word_t                    expect_q              [$];
  int                       expect_bit;
  int                       expect_channels;
  logic  [NUM_CHANNELS-1:0] expect_slice;
  logic                     expect_step;
  logic                     expect_done;
  logic                     expect_done_parity;
  logic                     expect_done_last;
  logic                     model_stream_armed;
  int                       stream_slices;
  int                       words_done;

  function automatic logic [NUM_CHANNELS-1:0] channel_mask(input int channels);
    return NUM_CHANNELS'((1 << channels) - 1);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q.delete();
      expect_bit = 0;
      model_stream_armed <= 1'b0;
      expect_done        <= 1'b0;
    end else begin
      expect_step = 1'b0;
      if (stream_ctrl.flush) begin
        expect_q.delete();
        expect_bit = 0;
      end else if (stream_ctrl.stream_step) begin
        if (expect_q.size() == 0 || expect_bit >= 64) begin
          report_error("stream step without stream bits");
        end else begin
          expect_step = 1'b1;
          expect_slice = NUM_CHANNELS'(expect_q[0].data >> expect_bit) &
              channel_mask(expect_channels);
          expect_bit += expect_channels;
          stream_slices++;
          expect_done_parity <= expect_q[0].parity;
          expect_done_last   <= expect_q[0].last;
          if (stream_ctrl.stream_last || expect_bit >= 64) words_done++;
          expect_done <= stream_ctrl.stream_last || expect_bit >= 64;
          if (stream_ctrl.stream_last || (expect_bit >= 64 && !expect_q[0].last)) begin
            void'(expect_q.pop_front());
            expect_bit = 0;
          end
        end
      end
      if (!expect_step) expect_done <= 1'b0;
      model_stream_armed <= expect_step;
      if (expect_step) model_channels_stream <= expect_slice;
    end
  end

  // Checked at the rising edge, where the driver's inputs are settled
  always @(posedge clk) begin
    if (rst_n) begin
      if (decomp_guard_stream.word_done !== (expect_done && !stream_ctrl.flush))
        report_error($sformatf(
                     "word_done %b, expected %b", decomp_guard_stream.word_done, expect_done));
      else if (expect_done && !stream_ctrl.flush && (decomp_guard_stream.parity !== expect_done_parity
                 || decomp_guard_stream.last !== expect_done_last))
        report_error("word_done parity or last flag wrong");
      if (decomp_guard_stream.flush !== stream_ctrl.flush) report_error("flush not passed on");
    end
  end

  // Model: the channel word seen at the sample edge enters at the next step
  logic [            63:0] model_ring;
  logic [  NUM_CHAINS-1:0] model_chain_si;
  logic [NUM_CHANNELS-1:0] model_channels;
  logic                    model_armed;
  logic                    model_chain_known;  // chain_si has no reset and keeps its value
  initial model_chain_known = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_ring     <= '0;
      model_channels <= '0;
      model_armed    <= 1'b0;
    end else begin
      model_armed <= seq_decomp_sample;
      if (seq_decomp_sample) model_channels <= tester_si;
      if (seq_prpg_ctrl.clear) begin
        model_ring <= '0;
      end else if (seq_prpg_ctrl.step) begin
        logic [63:0] next_ring;
        logic        armed;
        logic [63:0] inject;
        // A flush drops a slice loaded in the cycle before it
        armed = (model_armed || model_stream_armed) && !stream_ctrl.flush;
        inject = model_armed ? channels_to_ring(model_channels) :
            channels_to_ring(model_channels_stream);
        next_ring = times_x(model_ring) ^ (armed ? inject : '0);
        model_ring        <= next_ring;
        model_chain_si    <= armed ? phase_shift(next_ring) : phase_shift(model_ring);
        model_chain_known <= 1'b1;
        if (armed) step_count++;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (u_prpg.prpg_ring_q !== model_ring)
        report_error($sformatf("ring %h, expected %h", u_prpg.prpg_ring_q, model_ring));
      if (model_chain_known && chain_si !== model_chain_si)
        report_error("chain_si differs from the model");
      if (prpg_guard_parity.parity_predicted !== prpg_guard_parity.parity_actual)
        report_error("parity pair disagrees");
    end
  end

  // Stimulus on the falling edge: tester_si changes at random in every cycle
  // except the two before a sample, as a tester that holds it from E_n to
  // E_n + 2 would
  task automatic quiet();
    seq_decomp_sample = 1'b0;
    seq_prpg_ctrl     = '0;
    store_prpg_seed   = {$urandom, $urandom};
    tester_si         = NUM_CHANNELS'($urandom);
  endtask

  task automatic slot(input bit inject);
    // Cycle ending at E_n
    @(negedge clk);
    quiet();
    // Cycle ending at E_n + 1
    @(negedge clk);
    seq_decomp_sample = inject;
    tester_si         = NUM_CHANNELS'($urandom);
    // Cycle ending at E_n + 2
    @(negedge clk);
    seq_decomp_sample  = 1'b0;
    seq_prpg_ctrl.step = inject;
    // Cycle ending at E_n + 3
    @(negedge clk);
    quiet();
  endtask

  // One stream of random words, C bits per slot, the last word flagged
  task automatic queue_stream(input int channels, input int slots, input bit parity_wrong);
    int    words;
    word_t word;
    words = (slots * channels + 63) / 64;
    for (int n = 0; n < words; n++) begin
      word.data   = {$urandom, $urandom};
      word.parity = ^word.data ^ (parity_wrong && n == 0);
      word.last   = (n == words - 1);
      source_q.push_back(word);
      expect_q.push_back(word);
    end
  endtask

  // Stream steps on the sequencer's slot timing. Decision k waits for ready
  // and issues slot k+1 five cycles later, decision 0 also slot 0 one cycle
  // later, and every stream step is followed by a ring step. Decisions are
  // at least four cycles apart.
  localparam int unsigned PipeDepth = 8;

  task automatic stream_slots(input int channels, input int slots, input bit mark_last,
                              input int gap_max, input int flush_at);
    int slice_pipe[PipeDepth];
    bit last_pipe [PipeDepth];
    bit step_pipe [PipeDepth];
    int decision;
    int decisions;
    int hold;
    int cycle;
    bit busy;
    for (int i = 0; i < PipeDepth; i++) begin
      slice_pipe[i] = -1;
      last_pipe[i]  = 1'b0;
      step_pipe[i]  = 1'b0;
    end
    expect_channels      = channels;
    stream_ctrl.channels = TOPUP_C_W'(channels);
    decisions            = (slots > 1) ? slots - 1 : 1;
    decision             = 0;
    hold                 = 0;
    cycle                = 0;
    busy                 = 1'b1;
    while (busy) begin
      @(negedge clk);
      quiet();
      for (int i = 0; i < PipeDepth - 1; i++) begin
        slice_pipe[i] = slice_pipe[i+1];
        last_pipe[i]  = last_pipe[i+1];
        step_pipe[i]  = step_pipe[i+1];
      end
      slice_pipe[PipeDepth-1] = -1;
      last_pipe[PipeDepth-1]  = 1'b0;
      step_pipe[PipeDepth-1]  = 1'b0;
      if (decision < decisions) begin
        if (hold > 0) hold--;
        else if (decomp_seq_ready.ready) begin
          if (decision == 0) begin
            slice_pipe[1] = 0;
            last_pipe[1]  = mark_last && (slots == 1);
            step_pipe[2]  = 1'b1;
          end
          if (decision + 1 < slots) begin
            slice_pipe[5] = decision + 1;
            last_pipe[5]  = mark_last && (decision + 1 == slots - 1);
            step_pipe[6]  = 1'b1;
          end
          decision++;
          hold = 3 + $urandom_range(0, gap_max);
        end else begin
          ready_waits++;
          hold = 3;
        end
      end
      stream_ctrl.stream_step = (slice_pipe[0] >= 0);
      stream_ctrl.stream_last = last_pipe[0];
      stream_ctrl.flush       = (cycle == flush_at);
      seq_prpg_ctrl.step      = step_pipe[0];
      // A flush ends the attempt, as a retry or an exit does in the
      // sequencer, and only a ring step already on its way follows it
      if (stream_ctrl.flush) begin
        decision = decisions;
        for (int i = 1; i < PipeDepth; i++) begin
          slice_pipe[i] = -1;
          last_pipe[i]  = 1'b0;
          step_pipe[i]  = (i == 1) && step_pipe[i];
        end
      end
      cycle++;
      busy = (decision < decisions);
      for (int i = 0; i < PipeDepth; i++) busy |= step_pipe[i] || slice_pipe[i] >= 0;
    end
    @(negedge clk);
    quiet();
    stream_ctrl.stream_step = 1'b0;
    stream_ctrl.stream_last = 1'b0;
    stream_ctrl.flush       = 1'b0;
  endtask

  task automatic flush_stream();
    @(negedge clk);
    quiet();
    stream_ctrl.flush = 1'b1;
    @(negedge clk);
    stream_ctrl.flush = 1'b0;
    if (decomp_seq_ready.ready) report_error("ready after a flush");
  endtask

  // The unpacker stays not ready for a while, with no pop
  task automatic expect_stuck(input int cycles, input string what);
    int pops;
    pops = pop_count;
    repeat (cycles) begin
      @(negedge clk);
      if (decomp_seq_ready.ready) report_error({what, ": ready"});
    end
    if (pop_count != pops) report_error({what, ": popped"});
  endtask

  int ready_waits;

  initial begin
    error_count      = 0;
    step_count       = 0;
    stream_ctrl      = '0;
    source_delay_max = 0;
    ready_waits      = 0;
    stream_slices    = 0;
    words_done       = 0;
    pop_count        = 0;
    if (!(TestCase inside {"", "manufacturing", "stream_channels", "stream_slow", "stream_last",
                           "stream_run_out", "stream_flush"})) begin
      $display("FAIL: no case %s", TestCase);
      $fatal(1);
    end
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_decomp seed %0d", seed);
    rst_n = 1'b0;
    quiet();
    repeat (3) @(negedge clk);

    // Every output at its reset value
    if (decomp_guard_stream !== '0 || decomp_seq_ready !== '0 || decomp_store_pop !== '0
        || decomp_prpg_inject !== '0)
      report_error("an output is not 0 in reset");
    rst_n = 1'b1;

    if (TestCase inside {"", "manufacturing"}) begin
      // A sample in the first cycle after reset
      seq_decomp_sample = 1'b1;
      tester_si         = 8'hFF;
      @(negedge clk);
      seq_decomp_sample  = 1'b0;
      seq_prpg_ctrl.step = 1'b1;
      @(negedge clk);
      quiet();
      if (u_prpg.prpg_ring_q !== 64'h1111_1111_1111_1111) report_error("all channels set");

      // Each channel alone reaches its two ring bits
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        seq_prpg_ctrl.clear = 1'b1;
        @(negedge clk);
        quiet();
        seq_decomp_sample = 1'b1;
        tester_si         = NUM_CHANNELS'(1) << c;
        @(negedge clk);
        seq_decomp_sample  = 1'b0;
        seq_prpg_ctrl.step = 1'b1;
        @(negedge clk);
        quiet();
        if (u_prpg.prpg_ring_q !== (64'h11 << (8 * c))) report_error($sformatf("channel %0d", c));
      end

      // Run start: ring clear, sync slots with tester_si moving and no sample
      // or step, so the ring holds at zero, then the warm-up slots
      seq_prpg_ctrl.clear = 1'b1;
      @(negedge clk);
      quiet();
      for (int n = 0; n < SYNC_SLOTS; n++) begin
        slot(1'b0);
      end
      if (u_prpg.prpg_ring_q !== '0) report_error("ring moved in the sync slots");
      warmup_first_step = step_count;
      for (int n = 0; n < WARMUP_SLOTS; n++) begin
        slot(1'b1);
      end
      if (step_count - warmup_first_step != WARMUP_SLOTS)
        report_error("warm-up slots did not all inject");

      // Shift slots with capture slots between windows, and resets in
      // mid-traffic
      for (int n = 0; n < Slots; n++) begin
        slot(($urandom_range(0, 5) != 0));
        if ($urandom_range(0, 999) == 0) begin
          #($urandom_range(1, ClkHalfPeriod - 1));
          rst_n = 1'b0;
          @(negedge clk);
          rst_n = 1'b1;
        end
      end

      if (step_count < Slots / 2) report_error("too few injected steps");
    end

    // Every slice width over several words, and streams back to back
    if (TestCase inside {"", "stream_channels"}) begin
      for (int channels = 1; channels <= 8; channels *= 2) begin
        queue_stream(channels, 200, 1'b0);
        stream_slots(channels, 200, 1'b1, 0, -1);
        queue_stream(channels, 1, 1'b0);
        stream_slots(channels, 1, 1'b1, 0, -1);
      end
      queue_stream(8, 24, 1'b0);
      queue_stream(8, 16, 1'b0);
      stream_slots(8, 24, 1'b1, 2, -1);
      stream_slots(8, 16, 1'b1, 0, -1);
      if (expect_q.size() != 0) report_error("words left after the streams");
    end

    // A slow source makes slots wait, never skips or repeats a slice
    if (TestCase inside {"", "stream_slow"}) begin
      ready_waits      = 0;
      source_delay_max = 60;
      for (int n = 0; n < 8; n++) begin
        int channels;
        int slots;
        channels = 1 << $urandom_range(0, 3);
        slots    = $urandom_range(1, 300);
        queue_stream(channels, slots, 1'b0);
        stream_slots(channels, slots, 1'b1, $urandom_range(0, 3), -1);
      end
      source_delay_max = 0;
      if (ready_waits == 0) report_error("no wait for the source");
      if (expect_q.size() != 0) report_error("words left after the slow streams");
    end

    // The last slot leaves the last word whatever is left, with word_done,
    // and the next stream starts on a fresh word
    if (TestCase inside {"", "stream_last"}) begin
      for (int channels = 1; channels <= 8; channels *= 2) begin
        int slots;
        slots = 64 / channels + 3;
        queue_stream(channels, slots, 1'b1);
        queue_stream(channels, 5, 1'b0);
        words_done = 0;
        stream_slots(channels, slots, 1'b1, 1, -1);
        if (words_done != 2) report_error($sformatf("C=%0d: %0d words done", channels, words_done));
        stream_slots(channels, 5, 1'b1, 0, -1);
      end
      if (expect_q.size() != 0) report_error("words left after the last-slot streams");
    end

    // A last word that runs out without the last slot keeps the next
    // stream's words in the buffer until a flush
    if (TestCase inside {"", "stream_run_out"}) begin
      queue_stream(8, 8, 1'b0);
      queue_stream(8, 8, 1'b0);
      stream_slots(8, 8, 1'b0, 0, -1);
      expect_stuck(40, "run-out last word");
      flush_stream();
      queue_stream(4, 20, 1'b0);
      stream_slots(4, 20, 1'b1, 0, -1);
      if (expect_q.size() != 0) report_error("words left after the run-out");
    end

    // Flush with a word held, with a slice in flight and with an empty
    // unpacker, then a fresh stream
    if (TestCase inside {"", "stream_flush"}) begin
      for (int n = 0; n < 40; n++) begin
        int channels;
        channels         = 1 << $urandom_range(0, 3);
        source_delay_max = $urandom_range(0, 8);
        queue_stream(channels, 100, 1'b0);
        stream_slots(channels, 100, 1'b1, 0, $urandom_range(0, 120));
        flush_stream();
        if (expect_q.size() != 0) report_error("words left after a flush");
        queue_stream(channels, 10, 1'b0);
        stream_slots(channels, 10, 1'b1, 0, -1);
      end
      source_delay_max = 0;
    end

    $display("tb_decomp: %0d injected steps, %0d stream slices, %0d ready waits", step_count,
             stream_slices, ready_waits);
    if (error_count != 0) begin
      $display("FAIL: %0d errors", error_count);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
