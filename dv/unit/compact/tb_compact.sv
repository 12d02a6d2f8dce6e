// Compactor unit testbench
//
// Expected MISR inputs, group parities and tester outputs are computed from
// the column table and the group and tester formulas of the specification. Every sample
// pushes its expected word, parities and tag into a queue, and the outputs
// must match them exactly two cycles later, with nothing in between. In BIST
// mode tester_so must stay 0. Directed phases send a single-chain error down
// each of the 512 chains, drive random X-like values on masked chains
// against a fixed unmasked pattern, and play manufacturing runs on the slot
// grid, where tester_so must show the sync words and the tester values in
// exactly the slots and edges that the specification gives. The parity
// check error must stay clear through all of that, and the last phase flips
// one bit of each checked register in turn, in both modes, and expects the
// error on the next edge and until reset.
// TestCase keeps one case of the sequence, or every case when empty
module tb_compact #(
    parameter string TestCase = ""
);
  import uvl_pkg::*;

  bind uvl_compact uvl_compact_check u_compact_check (.*);

  // Registers with a parity check, by name for the fault phase
  typedef enum int {
    REG_CHAIN_S0,
    REG_CHAIN_PARITY_S0,
    REG_TAG_S0,
    REG_TAG_PARITY_S0,
    REG_SPACE_S1,
    REG_GROUPS_S1,
    REG_TAG_S1,
    REG_TAG_PARITY_S1,
    REG_TESTER_S2,
    REG_TESTER_PARITY_S2,
    REG_DELAY_DATA,
    REG_DELAY_PARITY,
    REG_TESTER_SO,
    REG_TESTER_SO_PARITY,
    REG_COUNT
  } checked_reg_e;

  // The models update with blocking assignments at the clock edge, and the
  // reset pulses use random delays that are never zero.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off ZERODLY */
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned ClkHalfPeriod = 1562;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned RandomSamples = 4000;
  localparam int unsigned Latency = 2;

  logic                             clk;
  logic                             rst_n;
  int unsigned                      seed;
  int unsigned                      error_count;
  int unsigned                      cycle_count;
  int unsigned                      word_check_count;
  logic                             check_outputs;

  logic          [  NUM_CHAINS-1:0] chain_so;
  seq_unload_t                      seq_unload_tag;
  logic          [  NUM_CHAINS-1:0] xmask_compact_mask;
  mode_e                            access_compact_mode;
  seq_tester_t                      seq_tester_frame;
  compact_misr_t                    compact_misr_data;
  compact_diag_t                    compact_diag_parity;
  logic          [NUM_CHANNELS-1:0] tester_so;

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

  uvl_compact dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .chain_so           (chain_so),
      .seq_unload_tag     (seq_unload_tag),
      .xmask_compact_mask (xmask_compact_mask),
      .access_compact_mode(access_compact_mode),
      .seq_tester_frame   (seq_tester_frame),
      .compact_misr_data  (compact_misr_data),
      .compact_diag_parity(compact_diag_parity),
      .tester_so          (tester_so)
  );

  task automatic report_error(input string message);
    error_count++;
    $display("ERROR at cycle %0d: %s", cycle_count, message);
    if (error_count > 20) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endtask

  // Column of chain j from the table
  function automatic logic [63:0] column(input int j);
    logic [63:0] result = '0;
    for (int tap = 0; tap < 3; tap++) begin
      result[uvl_table_pkg::CP_TAP_TABLE[j][tap]] = 1'b1;
    end
    return result;
  endfunction

  function automatic logic [63:0] compact_model(input logic [NUM_CHAINS-1:0] response,
                                                input logic [NUM_CHAINS-1:0] mask);
    logic [63:0] result = '0;
    for (int j = 0; j < NUM_CHAINS; j++) begin
      if (response[j] && !mask[j]) result ^= column(j);
    end
    return result;
  endfunction

  function automatic logic [7:0] tester_model(input logic [63:0] word);
    logic [7:0] result = '0;
    for (int i = 0; i < 64; i++) begin
      result[i%8] ^= word[i];
    end
    return result;
  endfunction

  // Group k is chains 16k to 16k+15
  function automatic logic [NUM_DIAG_GROUPS-1:0] parity_model(input logic [NUM_CHAINS-1:0] response,
                                                              input logic [NUM_CHAINS-1:0] mask);
    logic [NUM_DIAG_GROUPS-1:0] result = '0;
    for (int j = 0; j < NUM_CHAINS; j++) begin
      if (response[j] && !mask[j]) result[j/16] ^= 1'b1;
    end
    return result;
  endfunction

  // Expected outputs by arrival cycle
  typedef struct {
    int unsigned                due_cycle;
    logic [63:0]                word;
    logic [NUM_DIAG_GROUPS-1:0] parity;
    win_tag_t                   tag;
  } expect_t;

  expect_t expect_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_queue.delete();
    end else if (seq_unload_tag.sample) begin
      expect_t entry;
      entry.due_cycle = cycle_count + Latency;
      entry.word      = compact_model(chain_so, xmask_compact_mask);
      entry.parity    = parity_model(chain_so, xmask_compact_mask);
      entry.tag       = seq_unload_tag.tag;
      expect_queue.push_back(entry);
    end
  end

  // Expected tester_so after each edge of a manufacturing run, 0 elsewhere
  logic        [7:0] tester_at          [int unsigned];
  int unsigned       tester_value_count;

  always @(negedge clk) begin
    logic       valid_expected;
    logic [7:0] tester_expected;
    if (rst_n && check_outputs) begin
      if (compact_misr_data.check_error !== 1'b0) begin
        report_error("parity check error in a fault-free run");
      end
      tester_expected = tester_at.exists(cycle_count) ? tester_at[cycle_count] : 8'h00;
      if (tester_so !== tester_expected) begin
        report_error($sformatf("tester_so %h, expected %h", tester_so, tester_expected));
      end
      if (tester_expected != 0) tester_value_count++;
      valid_expected = expect_queue.size() != 0 && expect_queue[0].due_cycle == cycle_count;
      if (compact_misr_data.valid !== valid_expected) begin
        report_error($sformatf("valid %b, expected %b", compact_misr_data.valid, valid_expected));
      end
      if (compact_diag_parity.valid !== valid_expected) begin
        report_error("group parity valid differs from the word's");
      end
      if (valid_expected) begin
        if (compact_diag_parity.parity !== expect_queue[0].parity) begin
          report_error(
              $sformatf(
              "group parity %h, expected %h", compact_diag_parity.parity, expect_queue[0].parity));
        end
        if (compact_diag_parity.tag !== expect_queue[0].tag) begin
          report_error("tag did not travel with the group parity");
        end
        word_check_count++;
        if (compact_misr_data.data !== expect_queue[0].word) begin
          report_error($sformatf(
                       "word %h, expected %h", compact_misr_data.data, expect_queue[0].word));
        end
        if (compact_misr_data.parity !== ^expect_queue[0].word) begin
          report_error("word parity differs from the parity of the expected word");
        end
        if (compact_misr_data.tag !== expect_queue[0].tag) begin
          report_error("tag did not travel with its word");
        end
        if (compact_misr_data.tag_parity !== ^expect_queue[0].tag) begin
          report_error("tag parity differs from the parity of the expected tag");
        end
        void'(expect_queue.pop_front());
      end
    end
  end

  // Stimulus: the mask changes only together with a sample, as the active
  // mask of uvl_xmask does, and holds in the cycle after it
  task automatic drive_quiet();
    seq_tester_frame      = '0;
    seq_unload_tag.sample = 1'b0;
    seq_unload_tag.tag    = win_tag_t'($urandom);
    chain_so              = {16{$urandom}};
  endtask

  task automatic cycle();
    @(negedge clk);
    drive_quiet();
  endtask

  task automatic sample (input logic [NUM_CHAINS-1:0] response, input logic [NUM_CHAINS-1:0] mask,
                         input logic unload_valid);
    seq_unload_tag.sample           = 1'b1;
    seq_unload_tag.tag              = win_tag_t'($urandom);
    seq_unload_tag.tag.unload_valid = unload_valid;
    chain_so                        = response;
    xmask_compact_mask              = mask;
    cycle();
    cycle();
  endtask

  // The distance between samples is random from two cycles up
  task automatic random_traffic(input int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      sample ({16{$urandom}}, ($urandom_range(0, 2) == 0) ? '0 : {16{$urandom}}, $urandom_range(0, 5
              ) != 0);
      repeat ($urandom_range(0, 3)) cycle();
    end
  endtask

  // Manufacturing run on the slot grid: 8 warm-up slots, then windows of L
  // shift slots, each but the last followed by capture slots. The first slot
  // starts at edge E_0, slot n at E_0 + 4n. tester_at is keyed by the edge
  // count at the negedge after an edge.
  task automatic mfg_run(input int unsigned windows, input int unsigned shift_len,
                         input int unsigned capture_slots);
    int unsigned                  start_edge;
    int unsigned                  slot;
    logic        [NUM_CHAINS-1:0] response;
    logic        [NUM_CHAINS-1:0] mask;
    logic        [           7:0] value;

    access_compact_mode = MODE_MFG;
    repeat (3) cycle();
    start_edge = cycle_count + 4;
    slot       = 0;

    // Warm-up: sync in the cycle that ends at E_n + 2
    for (int unsigned n = 0; n < WARMUP_SLOTS; n++) begin
      for (int unsigned e = 0; e < SLOT_CYCLES; e++) begin
        tester_at[start_edge+4*n+2+e] = n[0] ? 8'h5A : 8'hA5;
      end
    end
    for (int unsigned n = 0; n < WARMUP_SLOTS; n++) begin
      while (cycle_count != start_edge + 4 * n + 1) cycle();
      seq_tester_frame.sync = 1'b1;
      seq_tester_frame.odd  = n[0];
      cycle();
    end
    slot = WARMUP_SLOTS;

    // Windows: sample in the cycle that ends at E_n - 1 of each shift slot
    for (int unsigned window = 0; window < windows; window++) begin
      for (int unsigned shift = 0; shift < shift_len; shift++) begin
        int unsigned edge_n = start_edge + 4 * slot;
        while (cycle_count != edge_n - 2) cycle();
        response = {16{$urandom}};
        mask     = ($urandom_range(0, 1) == 0) ? '0 : {16{$urandom}};
        if (window != 0) begin
          value = tester_model(compact_model(response, mask));
          for (int unsigned e = 0; e < SLOT_CYCLES; e++) begin
            if (value != 0) tester_at[edge_n+8+2+e] = value;
          end
        end
        seq_unload_tag.sample           = 1'b1;
        seq_unload_tag.tag              = win_tag_t'($urandom);
        seq_unload_tag.tag.unload_valid = window != 0;
        chain_so                        = response;
        xmask_compact_mask              = mask;
        cycle();
        slot++;
      end
      if (window != windows - 1) slot += capture_slots;
    end
    repeat (4 * SLOT_CYCLES) cycle();
    tester_at.delete();
    access_compact_mode = MODE_BIST;
    repeat (20) cycle();
  endtask

  // One bit of a checked register flipped for one edge. The simulator forces
  // whole variables only, so each register is forced to its own value with
  // one bit flipped. The forced values are static because a force may not
  // read automatic variables.
  logic     [                                       NUM_CHAINS-1:0] forced_chain;
  logic     [                                           MISR_W-1:0] forced_space;
  logic     [                                  NUM_DIAG_GROUPS-1:0] forced_groups;
  win_tag_t                                                         forced_tag;
  logic     [                                     NUM_CHANNELS-1:0] forced_tester;
  logic     [SLOT_CYCLES*TESTER_OUT_LATENCY_SLOTS*NUM_CHANNELS-1:0] forced_delay_data;
  logic     [             SLOT_CYCLES*TESTER_OUT_LATENCY_SLOTS-1:0] forced_delay_parity;
  logic                                                             forced_bit;

  task automatic force_flip(input checked_reg_e target);
    case (target)
      REG_CHAIN_S0: begin
        forced_chain = dut.compact_chain_so_s0_q ^
            (NUM_CHAINS'(1) << $urandom_range(0, NUM_CHAINS - 1));
        force dut.compact_chain_so_s0_q = forced_chain;
      end
      REG_CHAIN_PARITY_S0: begin
        forced_bit = !dut.compact_chain_parity_s0_q;
        force dut.compact_chain_parity_s0_q = forced_bit;
      end
      REG_TAG_S0: begin
        forced_tag = dut.compact_tag_s0_q ^
            win_tag_t'(1 << $urandom_range(0, $bits(win_tag_t) - 1));
        force dut.compact_tag_s0_q = forced_tag;
      end
      REG_TAG_PARITY_S0: begin
        forced_bit = !dut.compact_tag_parity_s0_q;
        force dut.compact_tag_parity_s0_q = forced_bit;
      end
      REG_SPACE_S1: begin
        forced_space = dut.compact_space_s1_q ^ (MISR_W'(1) << $urandom_range(0, MISR_W - 1));
        force dut.compact_space_s1_q = forced_space;
      end
      REG_GROUPS_S1: begin
        forced_groups = dut.compact_parity_s1_q ^
            (NUM_DIAG_GROUPS'(1) << $urandom_range(0, NUM_DIAG_GROUPS - 1));
        force dut.compact_parity_s1_q = forced_groups;
      end
      REG_TAG_S1: begin
        forced_tag = dut.compact_tag_s1_q ^
            win_tag_t'(1 << $urandom_range(0, $bits(win_tag_t) - 1));
        force dut.compact_tag_s1_q = forced_tag;
      end
      REG_TAG_PARITY_S1: begin
        forced_bit = !dut.compact_tag_parity_s1_q;
        force dut.compact_tag_parity_s1_q = forced_bit;
      end
      REG_TESTER_S2: begin
        forced_tester = dut.compact_tester_s2_q ^
            (NUM_CHANNELS'(1) << $urandom_range(0, NUM_CHANNELS - 1));
        force dut.compact_tester_s2_q = forced_tester;
      end
      REG_TESTER_PARITY_S2: begin
        forced_bit = !dut.compact_tester_parity_s2_q;
        force dut.compact_tester_parity_s2_q = forced_bit;
      end
      REG_DELAY_DATA: begin
        forced_delay_data = dut.compact_delay_data_q ^
            ($bits(forced_delay_data)'(1) << $urandom_range(0, $bits(forced_delay_data) - 1));
        force dut.compact_delay_data_q = forced_delay_data;
      end
      REG_DELAY_PARITY: begin
        forced_delay_parity = dut.compact_delay_parity_q ^
            ($bits(forced_delay_parity)'(1) << $urandom_range(0, $bits(forced_delay_parity) - 1));
        force dut.compact_delay_parity_q = forced_delay_parity;
      end
      REG_TESTER_SO: begin
        forced_tester = dut.tester_so_q ^ (NUM_CHANNELS'(1) << $urandom_range(0, NUM_CHANNELS - 1));
        force dut.tester_so_q = forced_tester;
      end
      default: begin
        forced_bit = !dut.compact_tester_so_parity_q;
        force dut.compact_tester_so_parity_q = forced_bit;
      end
    endcase
  endtask

  task automatic release_all();
    release dut.compact_chain_so_s0_q;
    release dut.compact_chain_parity_s0_q;
    release dut.compact_tag_s0_q;
    release dut.compact_tag_parity_s0_q;
    release dut.compact_space_s1_q;
    release dut.compact_parity_s1_q;
    release dut.compact_tag_s1_q;
    release dut.compact_tag_parity_s1_q;
    release dut.compact_tester_s2_q;
    release dut.compact_tester_parity_s2_q;
    release dut.compact_delay_data_q;
    release dut.compact_delay_parity_q;
    release dut.tester_so_q;
    release dut.compact_tester_so_parity_q;
  endtask

  // A flip in the delay line is seen at its end, up to the line's length later
  localparam int unsigned DelayCycles = SLOT_CYCLES * TESTER_OUT_LATENCY_SLOTS;

  task automatic check_flip(input checked_reg_e target, input mode_e mode);
    int unsigned waited;
    check_outputs = 1'b0;
    $assertoff;
    access_compact_mode = mode;
    // Load every stage down to the end of the delay line first
    random_traffic(4);
    repeat (DelayCycles + 4) cycle();
    repeat ($urandom_range(0, 3)) cycle();
    if (compact_misr_data.check_error !== 1'b0) begin
      report_error($sformatf("check error before the flip of register %0d", target));
    end
    force_flip(target);
    @(posedge clk);
    #1;
    release_all();
    waited = 0;
    while (compact_misr_data.check_error !== 1'b1 && waited < DelayCycles) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (compact_misr_data.check_error !== 1'b1) begin
      report_error($sformatf("flip of register %0d in mode %0d not caught", target, mode));
    end else if (waited != 0 && target != REG_DELAY_DATA && target != REG_DELAY_PARITY) begin
      report_error($sformatf("flip of register %0d caught %0d cycles late", target, waited));
    end
    // Traffic cannot clear it, only reset
    random_traffic(3);
    if (compact_misr_data.check_error !== 1'b1) begin
      report_error($sformatf("check error of register %0d did not stay set", target));
    end
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n               = 1'b1;
    access_compact_mode = MODE_BIST;
    drive_quiet();
    cycle();
    $asserton;
    check_outputs = 1'b1;
  endtask

  // Before the first sample after reset the unloaded registers are not
  // checked. The response register keeps its value through a reset, so a
  // power-on state that its parity bit does not match is planted instead.
  // The stage 1 word and the tester level load at every edge, so their
  // planted values stand for a power-on whose reset saw no clock edge, and
  // they are held over the first edge after rst_n rises, which is the edge
  // that would see such a value.
  task automatic check_quiet_after_reset();
    @(negedge clk);
    rst_n = 1'b0;
    forced_chain = dut.compact_chain_so_s0_q ^
        (NUM_CHAINS'(1) << $urandom_range(0, NUM_CHAINS - 1));
    force dut.compact_chain_so_s0_q = forced_chain;
    @(negedge clk);
    release dut.compact_chain_so_s0_q;
    rst_n        = 1'b1;

    forced_space = dut.compact_space_s1_q ^ (MISR_W'(1) << $urandom_range(0, MISR_W - 1));
    force dut.compact_space_s1_q = forced_space;
    forced_tester = dut.compact_tester_s2_q ^
        (NUM_CHANNELS'(1) << $urandom_range(0, NUM_CHANNELS - 1));
    force dut.compact_tester_s2_q = forced_tester;
    @(negedge clk);
    release dut.compact_space_s1_q;
    release dut.compact_tester_s2_q;
    repeat (DelayCycles + 8) cycle();
    if (compact_misr_data.check_error !== 1'b0) begin
      report_error("check error after reset before any sample");
    end
  endtask

  initial begin
    logic [NUM_CHAINS-1:0] base_response;
    logic [NUM_CHAINS-1:0] x_mask;
    logic [          63:0] columns_seen  [$];
    error_count      = 0;
    word_check_count = 0;
    check_outputs    = 1'b1;
    seed             = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_compact seed %0d", seed);
    if (!(TestCase inside {"", "words", "traffic", "manufacturing", "flips"})) begin
      $display("FAIL: no case %s", TestCase);
      $fatal(1);
    end
    rst_n               = 1'b0;
    xmask_compact_mask  = '0;
    access_compact_mode = MODE_BIST;
    tester_value_count  = 0;
    drive_quiet();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Sample in the first cycle after reset
    if (TestCase inside {"", "words"}) begin
      sample ('0, '0, 1'b1);

      // Columns are distinct and of weight three
      for (int j = 0; j < NUM_CHAINS; j++) begin
        if ($countones(column(j)) != 3) report_error($sformatf("column %0d weight", j));
        foreach (columns_seen[k]) begin
          if (columns_seen[k] == column(j)) report_error($sformatf("column %0d repeated", j));
        end
        columns_seen.push_back(column(j));
      end

      // A single-chain error reaches exactly its three MISR inputs
      base_response = {16{$urandom}};
      for (int j = 0; j < NUM_CHAINS; j++) begin
        logic [63:0] reference;
        sample (base_response, '0, 1'b1);
        reference = compact_misr_data.data;
        sample (base_response ^ (NUM_CHAINS'(1) << j), '0, 1'b1);
        if ((compact_misr_data.data ^ reference) !== column(j)) begin
          report_error($sformatf("chain %0d reached %h", j, compact_misr_data.data ^ reference));
        end
        // Masked, the same error reaches nothing
        x_mask = NUM_CHAINS'(1) << j;
        sample (base_response ^ (NUM_CHAINS'(1) << j), x_mask, 1'b1);
        if (compact_misr_data.data !== compact_model(base_response, x_mask)) begin
          report_error($sformatf("masked chain %0d leaked", j));
        end
      end

      // Random X-like values on masked chains leave the word unchanged
      x_mask        = {16{$urandom}};
      base_response = {16{$urandom}};
      sample (base_response, x_mask, 1'b1);
      begin
        logic [63:0] reference;
        reference = compact_misr_data.data;
        for (int trial = 0; trial < 200; trial++) begin
          sample ((base_response & ~x_mask) | ({16{$urandom}} & x_mask), x_mask, 1'b1);
          if (compact_misr_data.data !== reference) begin
            report_error("X-like values on masked chains changed the word");
          end
        end
      end
    end

    // Back-to-back samples and random traffic
    if (TestCase inside {"", "traffic"}) begin
      for (int index = 0; index < 20; index++) begin
        seq_unload_tag.sample = 1'b1;
        seq_unload_tag.tag    = win_tag_t'($urandom);
        chain_so              = {16{$urandom}};
        @(negedge clk);
      end
      drive_quiet();
      cycle();
      random_traffic(RandomSamples / 2);

      // Resets in mid-traffic
      for (int trial = 0; trial < 10; trial++) begin
        fork
          random_traffic($urandom_range(5, 60));
          begin
            repeat ($urandom_range(1, 100)) @(negedge clk);
            #($urandom_range(1, 2 * ClkHalfPeriod - 1));
            rst_n = 1'b0;
            #($urandom_range(1, 4 * ClkHalfPeriod));
            @(posedge clk);
            @(negedge clk);
            rst_n = 1'b1;
          end
        join
      end
      random_traffic(RandomSamples / 2);
      repeat (4) cycle();
    end

    // Manufacturing framing: one-slot windows, back-to-back windows with no
    // capture slot, and longer windows with up to four capture slots
    if (TestCase inside {"", "manufacturing"}) begin
      mfg_run(3, 1, 1);
      mfg_run(4, 3, 0);
      for (int trial = 0; trial < 10; trial++) begin
        mfg_run($urandom_range(2, 5), $urandom_range(1, 8), $urandom_range(0, 4));
      end
      if (tester_value_count < 200) report_error("too few tester values checked");
    end

    // Every checked register flipped in both modes
    if (TestCase inside {"", "flips"}) begin
      check_quiet_after_reset();
      for (int round = 0; round < 2; round++) begin
        for (int target = 0; target < REG_COUNT; target++) begin
          check_flip(checked_reg_e'(target), MODE_BIST);
          check_flip(checked_reg_e'(target), MODE_MFG);
        end
      end
      random_traffic(100);
    end

    $display("tb_compact: %0d words checked", word_check_count);
    if (word_check_count == 0) report_error("no word was checked");
    if (error_count != 0) begin
      $display("FAIL: %0d errors", error_count);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
