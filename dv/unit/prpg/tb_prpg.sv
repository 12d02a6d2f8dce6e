// Ring generator unit testbench
//
// The model keeps the ring as a polynomial over GF(2) and steps it with a
// carry-less multiply by x and a long division by p(x). Between reseeds
// without injection it also checks the ring against seed * x^n mod p(x),
// computed by square and multiply. chain_si is checked against the phase
// shifter table applied to the model's ring, with hold groups, and the
// parity pair must agree with each other and with the model in every cycle.
// A separate phase records every chain's sequence and looks for two chains
// that repeat each other within a short offset.
module tb_prpg;
  import uvl_pkg::*;

  bind uvl_prpg uvl_prpg_check u_prpg_check (.*);

  // The models update with blocking assignments at the clock edge, and the
  // reset pulses use random delays that are never zero.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off ZERODLY */
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned ClkHalfPeriod = 1562;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned RandomOperations = 20_000;
  localparam logic [64:0] PFull = 65'h1_B000_0000_0000_0001;
  localparam int unsigned SeparationWindow = 128;
  localparam int unsigned SeparationOffsets = 2000;
  localparam int unsigned SeparationSteps = SeparationWindow + SeparationOffsets;

  logic                          clk;
  logic                          rst_n;
  int unsigned                   seed;
  int unsigned                   error_count;
  int unsigned                   cycle_count;
  int unsigned                   jump_check_count;

  seq_prpg_t                     seq_prpg_ctrl;
  logic         [    RING_W-1:0] store_prpg_seed;
  decomp_prpg_t                  decomp_prpg_inject;
  logic         [NUM_CHAINS-1:0] chain_si;
  prpg_guard_t                   prpg_guard_parity;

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

  uvl_prpg dut (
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

  // Polynomial arithmetic modulo p(x)
  function automatic logic [63:0] poly_mulmod(input logic [63:0] a, input logic [63:0] b);
    logic [127:0] product;
    product = '0;
    for (int i = 0; i < 64; i++) begin
      if (b[i]) product ^= 128'(a) << i;
    end
    for (int i = 127; i >= 64; i--) begin
      if (product[i]) product ^= 128'(PFull) << (i - 64);
    end
    return product[63:0];
  endfunction

  function automatic logic [63:0] poly_x_power(input longint unsigned exponent);
    logic [63:0] result;
    logic [63:0] base;
    result = 64'd1;
    base   = 64'd2;
    for (longint unsigned e = exponent; e != 0; e >>= 1) begin
      if (e[0]) result = poly_mulmod(result, base);
      base = poly_mulmod(base, base);
    end
    return result;
  endfunction

  // Phase shifter from the table
  function automatic logic [NUM_CHAINS-1:0] phase_shift(input logic [63:0] ring);
    logic [NUM_CHAINS-1:0] result;
    for (int j = 0; j < NUM_CHAINS; j++) begin
      result[j] = ring[uvl_table_pkg::PS_TAP_TABLE[j][0]]
                ^ ring[uvl_table_pkg::PS_TAP_TABLE[j][1]]
                ^ ring[uvl_table_pkg::PS_TAP_TABLE[j][2]];
    end
    return result;
  endfunction

  // Reference model, updated at each rising edge
  logic            [          63:0] model_ring;
  logic            [NUM_CHAINS-1:0] model_chain_si;
  logic            [NUM_CHAINS-1:0] model_chain_known;  // loaded since reset, chain_si has none
  logic            [          63:0] model_segment_seed;
  longint unsigned                  model_segment_steps;
  logic                             model_segment_clean;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_ring          <= '0;
      model_chain_si      <= '0;
      model_chain_known   <= '0;
      model_segment_seed  <= '0;
      model_segment_steps <= 0;
      model_segment_clean <= 1'b1;
    end else if (seq_prpg_ctrl.clear) begin
      model_ring          <= '0;
      model_segment_seed  <= '0;
      model_segment_steps <= 0;
      model_segment_clean <= 1'b1;
    end else if (seq_prpg_ctrl.reseed) begin
      model_ring          <= store_prpg_seed;
      model_segment_seed  <= store_prpg_seed;
      model_segment_steps <= 0;
      model_segment_clean <= 1'b1;
    end else if (seq_prpg_ctrl.step) begin
      logic [NUM_CHAINS-1:0] shifted;
      logic [          63:0] next_ring;
      next_ring = poly_mulmod(model_ring, 64'd2) ^
          (decomp_prpg_inject.valid ? decomp_prpg_inject.inject : 64'd0);
      // A BIST step shifts out the ring before the step, a decompressor
      // step the ring after it
      shifted = phase_shift(decomp_prpg_inject.valid ? next_ring : model_ring);
      for (int group = 0; group < NUM_CHAIN_GROUPS; group++) begin
        if (!seq_prpg_ctrl.hold_groups[group]) begin
          model_chain_si[group*64+:64]    <= shifted[group*64+:64];
          model_chain_known[group*64+:64] <= '1;
        end
      end
      model_ring          <= next_ring;
      model_segment_steps <= model_segment_steps + 1;
      if (decomp_prpg_inject.valid && decomp_prpg_inject.inject != 0) begin
        model_segment_clean <= 1'b0;
      end
    end
  end

  // Checks half a cycle after every edge
  always @(negedge clk) begin
    if (rst_n) begin
      if (dut.prpg_ring_q !== model_ring) begin
        report_error($sformatf("ring %h, expected %h", dut.prpg_ring_q, model_ring));
      end
      if (((chain_si ^ model_chain_si) & model_chain_known) !== '0) begin
        for (int j = 0; j < NUM_CHAINS; j++) begin
          if (model_chain_known[j] && chain_si[j] !== model_chain_si[j]) begin
            report_error($sformatf(
                         "chain_si[%0d] is %b, expected %b", j, chain_si[j], model_chain_si[j]));
            break;
          end
        end
      end
      if (prpg_guard_parity.parity_predicted !== prpg_guard_parity.parity_actual
          || prpg_guard_parity.parity_actual !== ^model_ring) begin
        report_error($sformatf(
                     "parity predicted %b actual %b model %b",
                     prpg_guard_parity.parity_predicted,
                     prpg_guard_parity.parity_actual,
                     ^model_ring
                     ));
      end
      if (model_segment_clean && model_segment_steps != 0 && model_segment_steps % 37 == 0) begin
        jump_check_count++;
        if (model_ring !== poly_mulmod(model_segment_seed, poly_x_power(model_segment_steps))) begin
          report_error("model ring differs from seed * x^n mod p(x)");
        end
      end
    end
  end

  // Stimulus, driven on the falling edge
  task automatic drive_quiet();
    seq_prpg_ctrl.clear       = 1'b0;
    seq_prpg_ctrl.reseed      = 1'b0;
    seq_prpg_ctrl.step        = 1'b0;
    store_prpg_seed           = {$urandom, $urandom};
    seq_prpg_ctrl.hold_groups = '0;
    decomp_prpg_inject.valid  = 1'b0;
    decomp_prpg_inject.inject = {$urandom, $urandom};
  endtask

  task automatic cycle();
    @(negedge clk);
    drive_quiet();
  endtask

  task automatic do_reseed(input logic [63:0] value);
    seq_prpg_ctrl.reseed = 1'b1;
    store_prpg_seed      = value;
    cycle();
  endtask

  task automatic do_clear();
    seq_prpg_ctrl.clear = 1'b1;
    cycle();
  endtask

  task automatic do_step(input logic [NUM_CHAIN_GROUPS-1:0] hold, input logic inject_valid,
                         input logic [63:0] inject);
    seq_prpg_ctrl.step        = 1'b1;
    seq_prpg_ctrl.hold_groups = hold;
    decomp_prpg_inject.valid  = inject_valid;
    decomp_prpg_inject.inject = inject;
    cycle();
  endtask

  // Steps four cycles apart, as in a shift window
  task automatic run_window(input int unsigned shifts);
    for (int unsigned shift = 0; shift < shifts; shift++) begin
      do_step('0, 1'b0, '0);
      repeat (3) cycle();
    end
  endtask

  // Every chain's sequence over SeparationWindow + SeparationOffsets steps.
  // A window of chain i that starts d steps in must differ from the first
  // window of every other chain, and from its own for d > 0.
  task automatic check_separation();
    logic        [SeparationSteps-1:0] sequence_of   [NUM_CHAINS];
    int unsigned                       first_chain   [logic        [SeparationWindow-1:0]];
    int unsigned                       meeting_count;

    do_reseed({$urandom, $urandom});
    for (int unsigned step = 0; step < SeparationSteps; step++) begin
      do_step('0, 1'b0, '0);
      for (int chain = 0; chain < NUM_CHAINS; chain++) begin
        sequence_of[chain][step] = chain_si[chain];
      end
    end

    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      logic [SeparationWindow-1:0] start_window = sequence_of[chain][0+:SeparationWindow];
      if (first_chain.exists(start_window)) begin
        report_error($sformatf(
                     "chains %0d and %0d carry the same sequence", first_chain[start_window], chain
                     ));
      end
      first_chain[start_window] = chain;
    end

    meeting_count = 0;
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      for (int offset = 1; offset <= SeparationOffsets; offset++) begin
        logic [SeparationWindow-1:0] window = sequence_of[chain][offset+:SeparationWindow];
        if (first_chain.exists(window)) begin
          meeting_count++;
          if (meeting_count <= 4) begin
            report_error(
                $sformatf(
                "chain %0d repeats chain %0d %0d steps later", chain, first_chain[window], offset));
          end
        end
      end
    end
    $display("tb_prpg: %0d chains over %0d offsets, %0d repeats", NUM_CHAINS, SeparationOffsets,
             meeting_count);
  endtask

  task automatic random_operation();
    int unsigned choice = $urandom_range(0, 99);
    if (choice < 2) begin
      do_clear();
    end else if (choice < 5) begin
      do_reseed({$urandom, $urandom});
    end else if (choice < 70) begin
      do_step(($urandom_range(0, 3) == 0) ? NUM_CHAIN_GROUPS'($urandom) : '0, $urandom_range(0, 4
              ) == 0, {$urandom, $urandom});
    end else begin
      // Injection data without a step must not reach the ring
      decomp_prpg_inject.valid = $urandom_range(0, 1) == 1;
      cycle();
    end
  endtask

  initial begin
    error_count      = 0;
    jump_check_count = 0;
    seed             = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_prpg seed %0d", seed);
    rst_n = 1'b0;
    drive_quiet();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Step in the first cycle after reset, from the all-zero ring
    do_step('0, 1'b0, '0);
    if (chain_si !== '0) report_error("chain_si not zero after a step from zero");

    // Directed: seed 1 reaches x^64 = x^63 + x^61 + x^60 + 1 after 64 steps
    do_reseed(64'd1);
    repeat (64) do_step('0, 1'b0, '0);
    if (dut.prpg_ring_q !== 64'hB000_0000_0000_0001) begin
      report_error($sformatf("x^64 gave %h", dut.prpg_ring_q));
    end

    // A long window from a random seed, then a reseed in mid-stream
    do_reseed({$urandom, $urandom});
    run_window(200);
    do_reseed({$urandom, $urandom});
    repeat (300) do_step('0, 1'b0, '0);

    // Every chain over many steps, with each group held in turn
    for (int group = 0; group < NUM_CHAIN_GROUPS; group++) begin
      repeat (5) do_step(NUM_CHAIN_GROUPS'(1) << group, 1'b0, '0);
      do_step('0, 1'b0, '0);
    end

    // No two chains repeat each other within SeparationOffsets steps
    check_separation();

    // Injection into the next state
    do_clear();
    repeat (20) do_step('0, 1'b1, {$urandom, $urandom});
    do_clear();
    do_step('0, 1'b1, 64'h8000_0000_0000_0000);
    do_step('0, 1'b0, '0);
    if (dut.prpg_ring_q !== 64'hB000_0000_0000_0001) report_error("injected x^63 did not wrap");

    // Random operations with resets in mid-stream
    for (int unsigned block = 0; block < 20; block++) begin
      fork
        repeat (RandomOperations / 20) random_operation();
        begin
          if ($urandom_range(0, 1) == 1) begin
            repeat ($urandom_range(1, 800)) @(negedge clk);
            #($urandom_range(1, 2 * ClkHalfPeriod - 1));
            rst_n = 1'b0;
            #($urandom_range(1, 4 * ClkHalfPeriod));
            @(posedge clk);
            @(negedge clk);
            rst_n = 1'b1;
          end
        end
      join
    end

    if (jump_check_count == 0) report_error("no jump check ran");
    $display("tb_prpg: %0d jump checks", jump_check_count);
    if (error_count != 0) begin
      $display("FAIL: %0d errors", error_count);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
