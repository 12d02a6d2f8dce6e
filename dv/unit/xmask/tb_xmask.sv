// X-mask unit testbench
//
// We play the sequencer's window schedule: window w loads pattern w and
// unloads pattern w-1, each shift is a sample four cycles after the last, and
// interval i's mask base is committed at the capture of window i*P. After
// every sample with a valid unload the mask in force must be the base of the
// tag's interval, as the specification states it. A second check compares
// the output every cycle with a shadow and active model. Runs use P = 1 and
// longer intervals, commits moved early into the previous interval's
// unload, and resets in mid-run followed by a commit in the first cycle.
module tb_xmask;
  import uvl_pkg::*;

  bind uvl_xmask uvl_xmask_check u_xmask_check (.*);

  // The models update with blocking assignments at the clock edge, and the
  // reset pulses use random delays that are never zero.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off ZERODLY */
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned ClkHalfPeriod = 1562;
  localparam int unsigned WatchdogCycles = 400_000;

  logic                         clk;
  logic                         rst_n;
  int unsigned                  seed;
  int unsigned                  error_count;
  int unsigned                  cycle_count;
  int unsigned                  boundary_check_count;
  logic                         spec_check_enable;

  seq_xmask_t                   seq_xmask_base;
  seq_unload_t                  seq_unload_tag;
  logic        [NUM_CHAINS-1:0] xmask_compact_mask;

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

  uvl_xmask dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_xmask_base    (seq_xmask_base),
      .seq_unload_tag    (seq_unload_tag),
      .xmask_compact_mask(xmask_compact_mask)
  );

  task automatic report_error(input string message);
    error_count++;
    $display("ERROR at cycle %0d: %s", cycle_count, message);
    if (error_count > 20) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endtask

  // Shadow and active model
  logic [NUM_CHAINS-1:0] model_shadow;
  logic [NUM_CHAINS-1:0] model_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_shadow <= '0;
      model_active <= '0;
    end else begin
      if (seq_xmask_base.commit) model_shadow <= seq_xmask_base.mask;
      if (seq_unload_tag.sample && seq_unload_tag.tag.unload_valid
          && seq_unload_tag.tag.pattern_first && seq_unload_tag.tag.slot_first) begin
        model_active <= model_shadow;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && xmask_compact_mask !== model_active) begin
      report_error("active mask differs from the shadow and active model");
    end
  end

  // Stimulus
  logic [NUM_CHAINS-1:0] interval_mask[NUM_INTERVALS_MAX];

  task automatic drive_quiet();
    seq_xmask_base.commit = 1'b0;
    seq_xmask_base.mask   = {16{$urandom}};
    seq_unload_tag.sample = 1'b0;
    seq_unload_tag.tag    = win_tag_t'($urandom);
  endtask

  task automatic cycle();
    @(negedge clk);
    drive_quiet();
  endtask

  task automatic commit(input int unsigned interval);
    seq_xmask_base.commit = 1'b1;
    seq_xmask_base.mask   = interval_mask[interval%NUM_INTERVALS_MAX];
  endtask

  // One run of I intervals of P patterns with shift length L. With
  // early_commit, interval i+1's base is committed at a random shift of
  // interval i's unload instead of at the capture of window (i+1)*P.
  task automatic run(input int unsigned intervals, input int unsigned patterns,
                     input int unsigned shift_len, input logic early_commit,
                     input logic first_cycle_commit);
    int unsigned windows = intervals * patterns + 1;
    int unsigned early_window                       [NUM_INTERVALS_MAX];
    int unsigned early_shift                        [NUM_INTERVALS_MAX];
    int unsigned early_gap                          [NUM_INTERVALS_MAX];

    for (int unsigned interval = 0; interval < intervals; interval++) begin
      interval_mask[interval] = {16{$urandom}};
      if (interval == 0) begin
        early_window[interval] = 0;
      end else begin
        early_window[interval] = $urandom_range((interval - 1) * patterns + 1, interval * patterns);
      end
      early_shift[interval] = $urandom_range(0, shift_len - 1);
      early_gap[interval]   = $urandom_range(0, 2);
    end
    spec_check_enable = 1'b1;
    if (first_cycle_commit) commit(0);

    for (int unsigned window = 0; window < windows; window++) begin
      for (int unsigned shift = 0; shift < shift_len; shift++) begin
        int unsigned unload_pattern = window - 1;
        seq_unload_tag.sample            = 1'b1;
        seq_unload_tag.tag.unload_valid  = window != 0;
        seq_unload_tag.tag.interval      = INTERVAL_W'(unload_pattern / patterns);
        seq_unload_tag.tag.pattern       = PATTERN_W'(unload_pattern % patterns);
        seq_unload_tag.tag.pattern_first = unload_pattern % patterns == 0;
        seq_unload_tag.tag.pattern_last  = unload_pattern % patterns == patterns - 1;
        seq_unload_tag.tag.slot_first    = shift == 0;
        seq_unload_tag.tag.slot_last     = shift == shift_len - 1;
        // An early commit may share the cycle of a sample, the switch included
        if (early_commit && window != 0) begin
          int unsigned next_interval = (window - 1) / patterns + 1;
          if (next_interval < intervals && window == early_window[next_interval]
              && shift == early_shift[next_interval] && early_gap[next_interval] == 0) begin
            commit(next_interval);
          end
        end
        cycle();

        // Mask in force for the data registered by that sample
        if (window != 0 && spec_check_enable) begin
          boundary_check_count++;
          if (xmask_compact_mask !== interval_mask[unload_pattern/patterns]) begin
            report_error($sformatf(
                         "window %0d shift %0d: mask is not interval %0d's",
                         window,
                         shift,
                         unload_pattern / patterns
                         ));
          end
        end

        for (int unsigned gap = 0; gap < 3; gap++) begin
          int unsigned next_interval = (window - 1) / patterns + 1;
          if (early_commit && window != 0 && next_interval < intervals
              && window == early_window[next_interval] && shift == early_shift[next_interval]
              && early_gap[next_interval] == gap && gap != 0) begin
            commit(next_interval);
          end
          // Unload-invalid samples with random first and last flags, as in
          // the first window of a retry, must not switch the mask
          if (gap == 2 && $urandom_range(0, 3) == 0) begin
            seq_unload_tag.sample           = 1'b1;
            seq_unload_tag.tag.unload_valid = 1'b0;
          end
          cycle();
        end
      end

      // Capture, with the load-side commit of a new interval's base
      repeat ($urandom_range(1, 3)) cycle();
      if (window % patterns == 0 && window / patterns < intervals
          && !(early_commit && window != 0) && !(first_cycle_commit && window == 0)) begin
        commit(window / patterns);
      end
      cycle();
      repeat ($urandom_range(2, 12)) cycle();
    end
  endtask

  task automatic pulse_reset();
    #($urandom_range(1, 2 * ClkHalfPeriod - 1));
    spec_check_enable = 1'b0;
    rst_n             = 1'b0;
    #($urandom_range(1, 4 * ClkHalfPeriod));
    @(posedge clk);
    @(negedge clk);
    drive_quiet();
    rst_n = 1'b1;
  endtask

  initial begin
    error_count          = 0;
    boundary_check_count = 0;
    seed                 = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_xmask seed %0d", seed);
    rst_n = 1'b0;
    drive_quiet();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Commit in the first cycle after reset
    run(3, 4, 5, 1'b0, 1'b1);
    run(5, 1, 3, 1'b0, 1'b0);
    run(4, 3, 2, 1'b1, 1'b0);
    run(4, 1, 4, 1'b1, 1'b0);
    run(2, 2, 1, 1'b0, 1'b0);
    run(16, 2, 3, 1'b0, 1'b0);

    // Resets in mid-run, each followed by a fresh run
    for (int unsigned trial = 0; trial < 12; trial++) begin
      fork
        begin : traffic
          run($urandom_range(2, 5), $urandom_range(1, 4), $urandom_range(1, 6), $urandom_range(0, 1
              ) == 1, 1'b0);
        end
        begin
          repeat ($urandom_range(1, 300)) @(negedge clk);
          pulse_reset();
        end
      join_any
      disable traffic;
      disable fork;
      if (!rst_n) begin
        @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
      end
      drive_quiet();
      run($urandom_range(1, 3), $urandom_range(1, 3), $urandom_range(1, 4), 1'b0, 1'b1);
    end

    $display("tb_xmask: %0d sample checks", boundary_check_count);
    if (boundary_check_count == 0) report_error("no sample was checked");
    if (error_count != 0) begin
      $display("FAIL: %0d errors", error_count);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
