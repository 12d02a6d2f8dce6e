// MISR unit testbench
//
// We drive compact_misr_data directly and predict every signature with a
// polynomial model: the state is a polynomial over GF(2), a fold multiplies
// it by x with a carry-less product and reduces it by long division with
// q(x) = x^64 + x^4 + x^3 + x + 1, then adds the input word. Traffic is random
// with idle cycles, invalid words and unload-invalid words mixed in, and
// resets land in mid-traffic. Diagnostic re-run intervals restart the model
// at every pattern and expect a snapshot after each one. In manufacturing
// mode the model folds nothing and expects no snapshot. A directed phase
// folds two chain errors through their compactor columns from the table and
// expects a nonzero signature. The last phases plant a word whose compactor
// parity is wrong, and force one snapshot or MISR flop, and expect the parity
// duplicate to report each in the next cycle. The compactor's check error, a
// snapshot tag whose parity is wrong and a forced snapshot tag flop must each
// set the parity error on the next edge in both modes.
module tb_misr;
  import uvl_pkg::*;

  bind uvl_misr uvl_misr_check u_misr_check (.*);

  // The models update with blocking assignments at the clock edge, and the
  // reset pulses use random delays that are never zero.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off ZERODLY */
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned ClkHalfPeriod = 1562;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned RandomPatterns = 300;
  localparam int unsigned ErrorPairTrials = 300;

  logic          clk;
  logic          rst_n;
  int unsigned   seed;
  int unsigned   error_count;
  int unsigned   snapshot_count;
  int unsigned   cycle_count;

  mode_e         access_misr_mode;
  compact_misr_t compact_misr_stim;
  compact_misr_t compact_misr_data;
  logic          parity_flip;
  logic          tag_parity_flip;
  logic          compactor_error;
  misr_guard_t   misr_guard_sig;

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

  uvl_misr dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .access_misr_mode (access_misr_mode),
      .compact_misr_data(compact_misr_data),
      .misr_guard_sig   (misr_guard_sig)
  );

  task automatic report_error(input string message);
    error_count++;
    $display("ERROR at cycle %0d: %s", cycle_count, message);
    if (error_count > 20) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endtask

  // Polynomial model of x * M + c modulo q(x)
  localparam logic [64:0] QFull = 65'h1_0000_0000_0000_001B;

  function automatic logic [63:0] poly_mulmod(input logic [63:0] a, input logic [63:0] b);
    logic [127:0] product;
    product = '0;
    for (int i = 0; i < 64; i++) begin
      if (b[i]) product ^= 128'(a) << i;
    end
    for (int i = 127; i >= 64; i--) begin
      if (product[i]) product ^= 128'(QFull) << (i - 64);
    end
    return product[63:0];
  endfunction

  logic     [63:0] model_signature;
  logic            model_snapshot_pending;
  logic     [63:0] model_snapshot;
  win_tag_t        model_snapshot_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_signature        = '0;
      model_snapshot_pending = 1'b0;
    end else begin
      model_snapshot_pending = 1'b0;
      if (compact_misr_data.valid && compact_misr_data.tag.unload_valid
          && access_misr_mode == MODE_BIST) begin
        if ((compact_misr_data.tag.pattern_first || compact_misr_data.tag.diag)
            && compact_misr_data.tag.slot_first) begin
          model_signature = compact_misr_data.data;
        end else begin
          model_signature = poly_mulmod(model_signature, 64'h2) ^ compact_misr_data.data;
        end
        if (compact_misr_data.tag.slot_last) begin
          model_snapshot_pending = 1'b1;
          model_snapshot         = model_signature;
          model_snapshot_tag     = compact_misr_data.tag;
        end
      end
    end
  end

  // Output checks, half a cycle after each edge
  // Both are cleared while a forced flop is corrupting the MISR
  logic check_parity_error;
  logic check_signature;

  always @(negedge clk) begin
    if (rst_n) begin
      if (misr_guard_sig.sig_valid !== model_snapshot_pending) begin
        report_error($sformatf(
                     "sig_valid %0b, expected %0b", misr_guard_sig.sig_valid, model_snapshot_pending
                     ));
      end else if (model_snapshot_pending && check_signature) begin
        snapshot_count++;
        if (misr_guard_sig.signature !== model_snapshot) begin
          report_error($sformatf(
                       "signature %h, expected %h", misr_guard_sig.signature, model_snapshot));
        end
        if (misr_guard_sig.tag !== model_snapshot_tag) begin
          report_error("snapshot tag differs");
        end
      end
      if (check_parity_error && misr_guard_sig.parity_error !== 1'b0) begin
        report_error("parity error in a fault-free run");
      end
    end
  end

  // Stimulus
  // The word's parity is the one a fault-free compactor sends, unless
  // parity_flip plants a fault in one of its column XOR trees.
  always_comb begin
    compact_misr_data             = compact_misr_stim;
    compact_misr_data.parity      = (^compact_misr_stim.data) ^ parity_flip;
    compact_misr_data.tag_parity  = (^compact_misr_stim.tag) ^ tag_parity_flip;
    compact_misr_data.check_error = compactor_error;
  end

  task automatic drive_idle();
    compact_misr_stim.valid = 1'b0;
    compact_misr_stim.data  = 64'($urandom) << 32 | 64'($urandom);
    compact_misr_stim.tag   = win_tag_t'($urandom);
  endtask

  task automatic drive_word(input win_tag_t tag, input logic valid);
    compact_misr_stim.valid = valid;
    compact_misr_stim.data  = {$urandom, $urandom};
    compact_misr_stim.tag   = tag;
  endtask

  // One pattern's unload: shift_len valid words with random gaps
  task automatic run_pattern(
      input logic [INTERVAL_W-1:0] interval, input logic [PATTERN_W-1:0] pattern, input logic first,
      input logic last, input int unsigned shift_len, input logic unload_valid,
      input int unsigned max_gap, input logic diag = 1'b0);
    win_tag_t tag;
    for (int unsigned shift = 0; shift < shift_len; shift++) begin
      tag.unload_valid  = unload_valid;
      tag.diag          = diag;
      tag.interval      = interval;
      tag.pattern       = pattern;
      tag.pattern_first = first;
      tag.pattern_last  = last;
      tag.slot_first    = (shift == 0);
      tag.slot_last     = (shift == shift_len - 1);
      drive_word(tag, 1'b1);
      @(negedge clk);
      repeat ($urandom_range(
          0, max_gap
      )) begin
        // Idle cycles carry random words that must not fold
        if ($urandom_range(0, 1) == 1) begin
          tag              = win_tag_t'($urandom);
          tag.unload_valid = 1'b0;
          drive_word(tag, 1'b1);
        end else begin
          drive_idle();
        end
        @(negedge clk);
      end
    end
    drive_idle();
  endtask

  task automatic run_interval(input logic [INTERVAL_W-1:0] interval, input int unsigned patterns,
                              input int unsigned shift_len, input int unsigned max_gap,
                              input logic diag = 1'b0);
    for (int unsigned pattern = 0; pattern < patterns; pattern++) begin
      run_pattern(interval, PATTERN_W'(pattern), pattern == 0, pattern == patterns - 1, shift_len,
                  1'b1, max_gap, diag);
    end
  endtask

  // Diagnostic re-run: a pattern that is not the first still starts from zero,
  // and every pattern's last fold raises the signature valid
  task automatic check_directed_diag();
    win_tag_t tag;
    tag                     = '0;
    tag.unload_valid        = 1'b1;
    tag.diag                = 1'b1;
    tag.pattern             = 8'd3;
    tag.slot_first          = 1'b1;
    compact_misr_stim.valid = 1'b1;
    compact_misr_stim.data  = 64'h8000_0000_0000_0000;
    compact_misr_stim.tag   = tag;
    @(negedge clk);
    tag.slot_first         = 1'b0;
    tag.slot_last          = 1'b1;
    compact_misr_stim.data = 64'h0000_0000_0000_0001;
    compact_misr_stim.tag  = tag;
    @(negedge clk);
    drive_idle();
    if (misr_guard_sig.sig_valid !== 1'b1
        || misr_guard_sig.signature !== 64'h0000_0000_0000_001A) begin
      report_error($sformatf(
                   "directed diagnostic pattern gave %0b %h",
                   misr_guard_sig.sig_valid,
                   misr_guard_sig.signature
                   ));
    end
    // A one-shift pattern is its own first and last shift
    for (int unsigned pattern = 4; pattern < 8; pattern++) begin
      tag                     = '0;
      tag.unload_valid        = 1'b1;
      tag.diag                = 1'b1;
      tag.pattern             = PATTERN_W'(pattern);
      tag.slot_first          = 1'b1;
      tag.slot_last           = 1'b1;
      compact_misr_stim.valid = 1'b1;
      compact_misr_stim.data  = 64'(pattern) * 64'h0101_0101_0101_0101;
      compact_misr_stim.tag   = tag;
      @(negedge clk);
      if (misr_guard_sig.sig_valid !== 1'b1
          || misr_guard_sig.signature !== 64'(pattern) * 64'h0101_0101_0101_0101) begin
        report_error($sformatf(
                     "one-shift diagnostic pattern %0d gave %0b %h",
                     pattern,
                     misr_guard_sig.sig_valid,
                     misr_guard_sig.signature
                     ));
      end
    end
    drive_idle();
  endtask

  // Directed check of the fold against hand-computed values
  task automatic check_directed();
    win_tag_t tag;
    tag                     = '0;
    tag.unload_valid        = 1'b1;
    tag.pattern_first       = 1'b1;
    tag.slot_first          = 1'b1;
    compact_misr_stim.valid = 1'b1;
    compact_misr_stim.data  = 64'h8000_0000_0000_0000;
    compact_misr_stim.tag   = tag;
    @(negedge clk);
    // x * x^63 = x^64 = x^4 + x^3 + x + 1, then add 1
    tag.slot_first         = 1'b0;
    tag.slot_last          = 1'b1;
    compact_misr_stim.data = 64'h0000_0000_0000_0001;
    compact_misr_stim.tag  = tag;
    @(negedge clk);
    drive_idle();
    if (misr_guard_sig.signature !== 64'h0000_0000_0000_001A) begin
      report_error($sformatf("directed fold gave %h", misr_guard_sig.signature));
    end
  endtask

  // Compactor column of a chain from the table
  function automatic logic [63:0] column(input int chain);
    logic [63:0] result = '0;
    for (int tap = 0; tap < 3; tap++) begin
      result[uvl_table_pkg::CP_TAP_TABLE[chain][tap]] = 1'b1;
    end
    return result;
  endfunction

  // An error on chain first at shift 0 and one on chain second at shift
  // offset leave x^offset * c_first + c_second in the pattern's signature,
  // which must not be zero.
  task automatic fold_error_pair(input int first, input int second, input int unsigned offset);
    win_tag_t tag;
    for (int unsigned shift = 0; shift <= offset; shift++) begin
      tag                     = '0;
      tag.unload_valid        = 1'b1;
      tag.pattern_first       = 1'b1;
      tag.slot_first          = shift == 0;
      tag.slot_last           = shift == offset;
      compact_misr_stim.valid = 1'b1;
      compact_misr_stim.data  = '0;
      compact_misr_stim.tag   = tag;
      if (shift == 0) compact_misr_stim.data ^= column(first);
      if (shift == offset) compact_misr_stim.data ^= column(second);
      @(negedge clk);
    end
    drive_idle();
    if (misr_guard_sig.sig_valid === 1'b1 && misr_guard_sig.signature === '0) begin
      report_error(
          $sformatf(
          "errors on chain %0d and chain %0d %0d shifts later cancel", first, second, offset));
    end
  endtask

  task automatic check_error_pairs();
    for (int chain = 0; chain + 1 < NUM_CHAINS; chain++) begin
      fold_error_pair(chain, chain + 1, 1);
      fold_error_pair(chain + 1, chain, 1);
    end
    for (int trial = 0; trial < ErrorPairTrials; trial++) begin
      int first = $urandom_range(0, NUM_CHAINS - 1);
      int second = $urandom_range(0, NUM_CHAINS - 2);
      if (second >= first) second++;
      fold_error_pair(first, second, $urandom_range(0, CHAIN_LEN_MAX - 1));
    end
  endtask

  // Forced MISR flop caught by the parity duplicate. The forced value is
  // static because a force may not read automatic variables.
  logic [63:0] forced_signature;

  task automatic check_forced_fault(input int unsigned bit_index);
    win_tag_t tag;
    check_parity_error = 1'b0;
    check_signature    = 1'b0;
    $assertoff;
    forced_signature = dut.misr_signature_q ^ (64'd1 << bit_index);
    // The simulator forces whole variables only, so the register is forced to
    // its own value with one bit flipped.
    force dut.misr_signature_q = forced_signature;
    @(posedge clk);
    #1;
    if (dut.misr_guard_sig.parity_error !== 1'b1) begin
      report_error($sformatf("forced bit %0d not caught in one cycle", bit_index));
    end
    release dut.misr_signature_q;

    // A fold that starts from zero brings the pair back into agreement, and
    // the error must stay set regardless
    @(negedge clk);
    tag               = '0;
    tag.unload_valid  = 1'b1;
    tag.pattern_first = 1'b1;
    tag.slot_first    = 1'b1;
    drive_word(tag, 1'b1);
    @(negedge clk);
    drive_idle();
    repeat (3) @(negedge clk);
    if (dut.misr_parity_q !== ^dut.misr_signature_q) begin
      report_error("parity pair did not agree again after a restart");
    end
    if (dut.misr_guard_sig.parity_error !== 1'b1) begin
      report_error("parity error did not stay set");
    end
    // Only reset clears it
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    $asserton;
    check_parity_error = 1'b1;
    check_signature    = 1'b1;
  endtask

  // A word whose compactor parity disagrees with the word, as a stuck node in
  // a column XOR tree gives, must be reported on the edge after its fold
  task automatic check_compactor_fault();
    win_tag_t tag;
    check_parity_error = 1'b0;
    check_signature    = 1'b0;
    $assertoff;
    tag               = '0;
    tag.unload_valid  = 1'b1;
    tag.pattern_first = 1'b1;
    tag.slot_first    = 1'b1;
    drive_word(tag, 1'b1);
    @(negedge clk);
    tag.slot_first = 1'b0;
    drive_word(tag, 1'b1);
    parity_flip = 1'b1;
    @(negedge clk);
    parity_flip = 1'b0;
    drive_idle();
    @(posedge clk);
    #1;
    if (misr_guard_sig.parity_error !== 1'b1) begin
      report_error("compactor parity fault not caught on the edge after its fold");
    end
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    $asserton;
    check_parity_error = 1'b1;
    check_signature    = 1'b1;
  endtask

  // A flipped snapshot flop while the snapshot holds must be reported on the
  // next edge, although the MISR itself is intact
  logic [63:0] forced_snapshot;

  task automatic check_snapshot_fault(input int unsigned bit_index);
    check_parity_error = 1'b0;
    check_signature    = 1'b0;
    $assertoff;
    forced_snapshot = dut.misr_snapshot_q ^ (64'd1 << bit_index);
    force dut.misr_snapshot_q = forced_snapshot;
    @(posedge clk);
    #1;
    if (dut.misr_guard_sig.parity_error !== 1'b1) begin
      report_error($sformatf("forced snapshot bit %0d not caught in one cycle", bit_index));
    end
    release dut.misr_snapshot_q;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    $asserton;
    check_parity_error = 1'b1;
    check_signature    = 1'b1;
  endtask

  // The compactor's check error for one cycle, in either mode
  task automatic check_compactor_error(input mode_e mode);
    check_parity_error = 1'b0;
    check_signature    = 1'b0;
    $assertoff;
    access_misr_mode = mode;
    compactor_error  = 1'b1;
    @(posedge clk);
    #1;
    compactor_error = 1'b0;
    if (misr_guard_sig.parity_error !== 1'b1) begin
      report_error($sformatf("compactor check error in mode %0d not taken on the next edge", mode));
    end
    repeat (3) @(negedge clk);
    if (misr_guard_sig.parity_error !== 1'b1) begin
      report_error("compactor check error did not stay set");
    end
    rst_n = 1'b0;
    @(negedge clk);
    rst_n            = 1'b1;
    access_misr_mode = MODE_BIST;
    $asserton;
    check_parity_error = 1'b1;
    check_signature    = 1'b1;
  endtask

  // A last word whose tag parity is wrong, as a flop fault in the
  // compactor's tag gives, is reported once it is in the snapshot
  task automatic check_tag_parity_fault();
    win_tag_t tag;
    check_parity_error = 1'b0;
    check_signature    = 1'b0;
    $assertoff;
    tag               = '0;
    tag.unload_valid  = 1'b1;
    tag.pattern_first = 1'b1;
    tag.slot_first    = 1'b1;
    tag.slot_last     = 1'b1;
    tag.pattern       = PATTERN_W'($urandom);
    drive_word(tag, 1'b1);
    tag_parity_flip = 1'b1;
    @(posedge clk);
    #1;
    tag_parity_flip = 1'b0;
    drive_idle();
    @(posedge clk);
    #1;
    if (misr_guard_sig.parity_error !== 1'b1) begin
      report_error("snapshot tag with a wrong parity not caught on the edge after the snapshot");
    end
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    $asserton;
    check_parity_error = 1'b1;
    check_signature    = 1'b1;
  endtask

  // A flipped snapshot tag flop or tag parity flop, in either mode
  win_tag_t forced_tag;
  logic     forced_tag_parity;

  task automatic check_snapshot_tag_fault(input mode_e mode, input logic parity_flop);
    check_parity_error = 1'b0;
    check_signature    = 1'b0;
    $assertoff;
    access_misr_mode = mode;
    if (parity_flop) begin
      forced_tag_parity = !dut.misr_snapshot_tag_parity_q;
      force dut.misr_snapshot_tag_parity_q = forced_tag_parity;
    end else begin
      forced_tag = dut.misr_snapshot_tag_q ^
          win_tag_t'(1 << $urandom_range(0, $bits(win_tag_t) - 1));
      force dut.misr_snapshot_tag_q = forced_tag;
    end
    @(posedge clk);
    #1;
    release dut.misr_snapshot_tag_q;
    release dut.misr_snapshot_tag_parity_q;
    if (misr_guard_sig.parity_error !== 1'b1) begin
      report_error($sformatf(
                   "forced snapshot tag flop (parity %0b) in mode %0d not caught", parity_flop, mode
                   ));
    end
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n            = 1'b1;
    access_misr_mode = MODE_BIST;
    $asserton;
    check_parity_error = 1'b1;
    check_signature    = 1'b1;
  endtask

  initial begin
    int unsigned shift_len;
    seed               = 1;
    error_count        = 0;
    snapshot_count     = 0;
    check_parity_error = 1'b1;
    check_signature    = 1'b1;
    parity_flip        = 1'b0;
    tag_parity_flip    = 1'b0;
    compactor_error    = 1'b0;
    rst_n              = 1'b0;
    access_misr_mode   = MODE_BIST;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_misr seed %0d", seed);
    drive_idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Fold in the first cycle after reset
    check_directed();

    // Intervals of several patterns, back to back and with gaps
    run_interval(4'd0, 3, 5, 0);
    run_interval(4'd1, 4, 7, 3);
    run_interval(4'd2, 1, 1, 2);
    run_interval(4'd3, 2, 200, 0);

    // Diagnostic re-runs, directed and then next to normal intervals
    check_directed_diag();
    run_interval(4'd7, 4, 6, 1, 1'b1);
    run_interval(4'd8, 3, 5, 0);
    run_interval(4'd7, 5, 1, 2, 1'b1);
    run_interval(4'd9, 2, 33, 0, 1'b1);

    // Two chain errors in one unload
    check_error_pairs();

    // Unload-invalid window between intervals reaches nothing
    run_pattern(4'd4, 8'd0, 1'b1, 1'b1, 6, 1'b0, 2);
    run_interval(4'd4, 3, 9, 1);

    // Manufacturing mode keeps the MISR idle, and a BIST interval after it
    // starts from zero again
    access_misr_mode = MODE_MFG;
    run_interval(4'd0, 3, 7, 1);
    run_interval(4'd1, 2, 4, 0, 1'b1);
    run_pattern(4'd2, 8'd1, 1'b0, 1'b1, 5, 1'b1, 0);
    access_misr_mode = MODE_BIST;
    run_interval(4'd2, 2, 5, 1);

    // Random traffic with resets in mid-pattern
    for (int unsigned round = 0; round < RandomPatterns / 10; round++) begin
      shift_len = $urandom_range(1, 40);
      fork
        run_interval(INTERVAL_W'(round), $urandom_range(1, 10), shift_len, $urandom_range(0, 4),
                     1'($urandom_range(0, 2) == 0));
        begin
          if ($urandom_range(0, 3) == 0) begin
            repeat ($urandom_range(1, 200)) @(negedge clk);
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

    // Compactor parity and snapshot faults
    for (int unsigned trial = 0; trial < 4; trial++) begin
      run_pattern(4'd5, 8'd0, 1'b1, 1'b0, $urandom_range(1, 12), 1'b1, 1);
      check_compactor_fault();
      run_interval(4'd5, 2, $urandom_range(1, 12), 1);
      repeat ($urandom_range(1, 5)) @(negedge clk);
      check_snapshot_fault($urandom_range(0, 63));
    end

    // Parity duplicate against forced flops, in mid-interval
    for (int unsigned trial = 0; trial < 8; trial++) begin
      run_pattern(4'd5, 8'd0, 1'b1, 1'b0, $urandom_range(1, 12), 1'b1, 1);
      check_forced_fault($urandom_range(0, 63));
    end
    run_interval(4'd6, 3, 10, 1);

    // Compactor check error and snapshot tag parity, in both modes
    for (int unsigned trial = 0; trial < 4; trial++) begin
      run_interval(4'd10, 2, $urandom_range(1, 12), 1);
      check_compactor_error(MODE_BIST);
      check_compactor_error(MODE_MFG);
      run_interval(4'd11, 1, $urandom_range(1, 12), 1);
      check_tag_parity_fault();
      run_interval(4'd12, 2, $urandom_range(1, 12), 1);
      check_snapshot_tag_fault(MODE_BIST, trial[0]);
      run_interval(4'd13, 2, $urandom_range(1, 12), 1);
      check_snapshot_tag_fault(MODE_MFG, !trial[0]);
    end
    run_interval(4'd6, 3, 10, 1);

    if (snapshot_count == 0) report_error("no snapshot was checked");
    $display("tb_misr: %0d snapshots checked", snapshot_count);
    if (error_count != 0) begin
      $display("FAIL: %0d errors", error_count);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
