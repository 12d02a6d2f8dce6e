// Decompressor unit testbench
//
// The decompressor drives the real ring generator on the manufacturing slot
// schedule: tester_si sampled one edge after the slot start and the ring step
// one edge later. The model follows the specification's manufacturing rule,
// R' = x * R + inject mod p(x) with channel c on ring bits 8c and 8c+4, and
// the chains take the phase shift of the new ring.
module tb_decomp;
  import uvl_pkg::*;

  bind uvl_decomp uvl_decomp_check u_decomp_check (.*);
  bind uvl_prpg uvl_prpg_check u_prpg_check (.*);

  /* verilator lint_off BLKSEQ */

  localparam int unsigned ClkHalfPeriod = 1562;
  localparam int unsigned WatchdogCycles = 100_000;
  localparam int unsigned Slots = 4000;
  localparam logic [64:0] PFull = 65'h1_B000_0000_0000_0001;

  logic                            clk;
  logic                            rst_n;
  int unsigned                     seed;
  int unsigned                     error_count;
  int unsigned                     cycle_count;
  int unsigned                     step_count;
  int unsigned                     warmup_first_step;

  logic         [NUM_CHANNELS-1:0] tester_si;
  logic                            seq_decomp_sample;
  seq_prpg_t                       seq_prpg_ctrl;
  logic         [      RING_W-1:0] store_prpg_seed;
  decomp_prpg_t                    decomp_prpg_inject;
  logic         [  NUM_CHAINS-1:0] chain_si;
  prpg_guard_t                     prpg_guard_parity;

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

  uvl_decomp u_decomp (
      .clk               (clk),
      .rst_n             (rst_n),
      .tester_si         (tester_si),
      .seq_decomp_sample (seq_decomp_sample),
      .decomp_prpg_inject(decomp_prpg_inject)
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
        next_ring = times_x(model_ring) ^ (model_armed ? channels_to_ring(model_channels) : '0);
        model_ring        <= next_ring;
        model_chain_si    <= model_armed ? phase_shift(next_ring) : phase_shift(model_ring);
        model_chain_known <= 1'b1;
        if (model_armed) step_count++;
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

  initial begin
    error_count = 0;
    step_count  = 0;
    seed        = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_decomp seed %0d", seed);
    rst_n = 1'b0;
    quiet();
    repeat (3) @(negedge clk);
    rst_n             = 1'b1;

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

    $display("tb_decomp: %0d injected steps", step_count);
    if (step_count < Slots / 2) report_error("too few injected steps");
    if (error_count != 0) begin
      $display("FAIL: %0d errors", error_count);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
