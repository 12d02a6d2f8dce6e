// X-mask unit testbench
//
// We play the sequencer's window schedule: window w loads pattern w and
// unloads pattern w-1, each shift is a sample four cycles after the last with
// its tag decided three cycles before it, and interval i's mask base is
// committed at the capture of window i*P. A store model pushes override
// entries into the stage one pattern ahead, as soon as the stage is free or
// holds the same pattern, and holds the first sample of a window until every
// entry of its pattern is pushed. After every sample with a valid unload the
// mask in force must be the one the specification gives for the tag's
// pattern: the interval base with the pattern's override words in BIST mode,
// the register base with the highest matching register entry in
// manufacturing mode.
module tb_xmask;
  import uvl_pkg::*;

  bind uvl_xmask uvl_cover_xmask u_cover_xmask (.*);
  bind uvl_xmask uvl_xmask_check u_xmask_check (.*);

  // The models update with blocking assignments at the clock edge, and the
  // reset pulses use random delays that are never zero.
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off ZERODLY */
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned ClkHalfPeriod = 1562;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned KeyW = INTERVAL_W + PATTERN_W;

  logic                           clk;
  logic                           rst_n;
  int unsigned                    seed;
  int unsigned                    error_count;
  int unsigned                    cycle_count;
  int unsigned                    sample_check_count;
  int unsigned                    override_check_count;
  int unsigned                    mfg_override_check_count;
  logic                           spec_check_enable;

  cfg_len_t                       access_xmask_len;
  access_xmask_t                  access_xmask_mfg;
  seq_xmask_t                     seq_xmask_base;
  logic          [NUM_CHAINS-1:0] store_xmask_base;
  seq_unload_t                    seq_unload_tag;
  store_xmask_t                   store_xmask_stage;
  logic          [NUM_CHAINS-1:0] xmask_compact_mask;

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
      .access_xmask_len  (access_xmask_len),
      .access_xmask_mfg  (access_xmask_mfg),
      .seq_xmask_base    (seq_xmask_base),
      .store_xmask_base  (store_xmask_base),
      .seq_unload_tag    (seq_unload_tag),
      .store_xmask_stage (store_xmask_stage),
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

  // Run description
  logic        [NUM_CHAINS-1:0] interval_mask[NUM_INTERVALS_MAX];
  logic                         mode_mfg;
  int unsigned                  run_patterns;

  // BIST override table of the run, sorted by key
  typedef struct {
    int unsigned              interval;
    int unsigned              pattern;
    int unsigned              group;
    logic [CHAIN_GROUP_W-1:0] word;
  } entry_t;

  entry_t      table_entries     [$];
  int unsigned push_next;
  bit          model_stage_valid;
  int unsigned model_stage_key;
  int unsigned started_key;
  bit          started_any;

  function automatic int unsigned key_of(input int unsigned interval, input int unsigned pattern);
    return interval * 256 + pattern;
  endfunction

  // Mask that the specification gives for the unload of one pattern
  function automatic logic [NUM_CHAINS-1:0] expected_mask(
      input int unsigned interval, input int unsigned pattern, output bit overridden);
    logic        [NUM_CHAINS-1:0] mask;
    int unsigned                  run_pattern;
    overridden = 1'b0;
    if (mode_mfg) begin
      mask        = access_xmask_mfg.mask;
      run_pattern = interval * run_patterns + pattern;
      for (int unsigned e = 0; e < MFG_OVERRIDES; e++) begin
        if (e < access_xmask_mfg.override_count &&
            access_xmask_mfg.overrides[e].pattern == RUN_PATTERN_W'(run_pattern)) begin
          mask[access_xmask_mfg.overrides[e].group*CHAIN_GROUP_W+:CHAIN_GROUP_W] =
              access_xmask_mfg.overrides[e].word;
          overridden = 1'b1;
        end
      end
    end else begin
      mask = interval_mask[interval];
      foreach (table_entries[e]) begin
        if (table_entries[e].interval == interval && table_entries[e].pattern == pattern) begin
          mask[table_entries[e].group*CHAIN_GROUP_W+:CHAIN_GROUP_W] = table_entries[e].word;
          overridden                                                = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  // Stimulus
  task automatic drive_quiet();
    seq_xmask_base.commit   = 1'b0;
    store_xmask_base        = {16{$urandom}};
    seq_unload_tag.sample   = 1'b0;
    store_xmask_stage.clear = 1'b0;
    store_xmask_stage.push  = 1'b0;
    store_xmask_stage.entry = override_entry_t'({$urandom, $urandom, $urandom});
  endtask

  // Store model: one push per cycle at most, never past a started pattern
  task automatic store_step(input int unsigned percent);
    int unsigned key;
    if (mode_mfg || push_next >= table_entries.size()) return;
    key = key_of(table_entries[push_next].interval, table_entries[push_next].pattern);
    if (model_stage_valid && model_stage_key != key) return;
    if (started_any && key <= started_key) begin
      report_error("testbench: entry left behind its pattern");
      return;
    end
    if ($urandom_range(1, 100) > percent) return;
    store_xmask_stage.push           = 1'b1;
    store_xmask_stage.entry.interval = INTERVAL_W'(table_entries[push_next].interval);
    store_xmask_stage.entry.pattern  = PATTERN_W'(table_entries[push_next].pattern);
    store_xmask_stage.entry.group    = GROUP_W'(table_entries[push_next].group);
    store_xmask_stage.entry.word     = table_entries[push_next].word;
    model_stage_valid                = 1'b1;
    model_stage_key                  = key;
    push_next++;
  endtask

  task automatic cycle();
    @(negedge clk);
    drive_quiet();
    store_step(60);
  endtask

  function automatic bit entries_pending(input int unsigned key);
    return push_next < table_entries.size() &&
        key_of(table_entries[push_next].interval, table_entries[push_next].pattern) <= key;
  endfunction

  task automatic commit(input int unsigned interval);
    seq_xmask_base.commit = 1'b1;
    store_xmask_base      = interval_mask[interval%NUM_INTERVALS_MAX];
  endtask

  // BIST table with several entries on some patterns, runs of consecutive
  // patterns and the last pattern of each interval
  task automatic build_table(input int unsigned intervals, input int unsigned patterns,
                             input int unsigned density);
    table_entries.delete();
    for (int unsigned interval = 0; interval < intervals; interval++) begin
      for (int unsigned pattern = 0; pattern < patterns; pattern++) begin
        bit          [NUM_CHAIN_GROUPS-1:0] used;
        int unsigned                        count;
        used  = '0;
        count = 0;
        if ($urandom_range(0, 99) < density || pattern == patterns - 1) begin
          count = $urandom_range(1, NUM_CHAIN_GROUPS);
        end
        for (int unsigned n = 0; n < count; n++) begin
          entry_t      entry;
          int unsigned group;
          do group = $urandom_range(0, NUM_CHAIN_GROUPS - 1); while (used[group]);
          used[group]    = 1'b1;
          entry.interval = interval;
          entry.pattern  = pattern;
          entry.group    = group;
          entry.word     = {$urandom, $urandom};
          table_entries.push_back(entry);
        end
      end
    end
  endtask

  // Manufacturing register table, entries on few run patterns so that
  // several meet on one pattern and on one group
  task automatic build_mfg(input int unsigned intervals, input int unsigned patterns);
    int unsigned total = intervals * patterns;
    access_xmask_mfg.mask           = {16{$urandom}};
    access_xmask_mfg.override_count = MFG_OVR_COUNT_W'($urandom_range(0, MFG_OVERRIDES));
    for (int unsigned e = 0; e < MFG_OVERRIDES; e++) begin
      access_xmask_mfg.overrides[e].pattern =
          RUN_PATTERN_W'($urandom_range(0, (total < 4) ? total - 1 : 3) * $urandom_range(1, 2));
      access_xmask_mfg.overrides[e].group = GROUP_W'($urandom_range(0, 2));
      access_xmask_mfg.overrides[e].word = {$urandom, $urandom};
    end
  endtask

  // One run of I intervals of P patterns with shift length L
  task automatic run(input int unsigned intervals, input int unsigned patterns,
                     input int unsigned shift_len, input logic early_commit,
                     input logic first_cycle_commit, input logic mfg, input int unsigned density);
    int unsigned windows = intervals * patterns + 1;
    int unsigned early_window                       [NUM_INTERVALS_MAX];
    int unsigned early_shift                        [NUM_INTERVALS_MAX];

    mode_mfg                       = mfg;
    run_patterns                   = patterns;
    access_xmask_len.mode          = mfg ? MODE_MFG : MODE_BIST;
    access_xmask_len.pattern_last  = PATTERN_W'(patterns - 1);
    access_xmask_len.interval_last = INTERVAL_W'(intervals - 1);
    for (int unsigned interval = 0; interval < intervals; interval++) begin
      interval_mask[interval] = {16{$urandom}};
      early_window[interval]  = interval * patterns;
      early_shift[interval]   = $urandom_range(0, shift_len - 1);
    end
    if (mfg) build_mfg(intervals, patterns);
    else build_table(intervals, patterns, density);

    // A new run clears the stage, as a start or restart does
    @(negedge clk);
    drive_quiet();
    store_xmask_stage.clear = 1'b1;
    push_next               = 0;
    model_stage_valid       = 1'b0;
    started_any             = 1'b0;
    spec_check_enable       = 1'b1;
    if (first_cycle_commit && !mfg) commit(0);

    for (int unsigned window = 0; window < windows; window++) begin
      int unsigned unload_pattern = window - 1;
      int unsigned unload_interval = unload_pattern / patterns;
      int unsigned unload_in_interval = unload_pattern % patterns;

      // The sequencer holds the window until its pattern is staged
      if (window != 0 && !mfg) begin
        while (entries_pending(
            key_of(unload_interval, unload_in_interval)
        )) begin
          @(negedge clk);
          drive_quiet();
          store_step(100);
        end
      end

      for (int unsigned shift = 0; shift < shift_len; shift++) begin
        bit                    overridden;
        logic [NUM_CHAINS-1:0] expected;

        // Decision: the tag of the coming sample
        seq_unload_tag.tag.unload_valid  = window != 0;
        seq_unload_tag.tag.diag          = 1'b0;
        seq_unload_tag.tag.interval      = INTERVAL_W'(unload_interval);
        seq_unload_tag.tag.pattern       = PATTERN_W'(unload_in_interval);
        seq_unload_tag.tag.pattern_first = unload_in_interval == 0;
        seq_unload_tag.tag.pattern_last  = unload_in_interval == patterns - 1;
        seq_unload_tag.tag.slot_first    = shift == 0;
        seq_unload_tag.tag.slot_last     = shift == shift_len - 1;
        if (window == 0) begin
          seq_unload_tag.tag.interval = INTERVAL_W'($urandom);
          seq_unload_tag.tag.pattern  = PATTERN_W'($urandom);
        end
        cycle();
        cycle();

        // Sample, and the pattern start it may carry, with no push in the
        // same cycle as the store never pushes into a stage being consumed
        @(negedge clk);
        drive_quiet();
        seq_unload_tag.sample = 1'b1;
        if (window != 0 && shift == 0 && !mfg) begin
          if (model_stage_valid && model_stage_key == key_of(
                  unload_interval, unload_in_interval
              )) begin
            model_stage_valid = 1'b0;
          end
          started_any = 1'b1;
          started_key = key_of(unload_interval, unload_in_interval);
        end
        @(negedge clk);
        drive_quiet();

        if (window != 0 && spec_check_enable) begin
          expected = expected_mask(unload_interval, unload_in_interval, overridden);
          sample_check_count++;
          if (overridden && shift == 0) begin
            if (mfg) mfg_override_check_count++;
            else override_check_count++;
          end
          if (xmask_compact_mask !== expected) begin
            report_error($sformatf(
                         "%s window %0d shift %0d: mask is not that of interval %0d pattern %0d",
                         mfg ? "mfg" : "bist",
                         window,
                         shift,
                         unload_interval,
                         unload_in_interval
                         ));
          end
        end
        store_step(60);

        // An early commit comes after the last pattern start of the interval
        // before, anywhere in the window that unloads that pattern
        if (early_commit && !mfg && window != 0 && unload_interval + 1 < intervals &&
            window == early_window[unload_interval+1] && shift == early_shift[unload_interval+1]) begin
          commit(unload_interval + 1);
        end

        // Unload-invalid samples with random first flags, as in the first
        // window of a retry, must not move the mask
        if ($urandom_range(0, 5) == 0) begin
          seq_unload_tag.tag.unload_valid = 1'b0;
          seq_unload_tag.tag.slot_first   = 1'($urandom);
          cycle();
          cycle();
          seq_unload_tag.sample = 1'b1;
          cycle();
        end
      end

      // Capture, with the load-side commit of a new interval's base
      repeat ($urandom_range(1, 3)) cycle();
      if (!mfg && window % patterns == 0 && window / patterns < intervals &&
          !(early_commit && window != 0) && !(first_cycle_commit && window == 0)) begin
        commit(window / patterns);
      end
      cycle();
      repeat ($urandom_range(2, 12)) cycle();
    end
    if (!mfg && push_next != table_entries.size()) begin
      report_error("testbench: entries left over at the end of the run");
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
    error_count              = 0;
    sample_check_count       = 0;
    override_check_count     = 0;
    mfg_override_check_count = 0;
    seed                     = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_xmask seed %0d", seed);
    access_xmask_len = '0;
    access_xmask_mfg = '0;
    seq_unload_tag   = '0;
    rst_n            = 1'b0;
    drive_quiet();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // BIST: bases only, then overrides on every pattern, sparse overrides,
    // one pattern per interval and one shift per pattern
    run(3, 4, 5, 1'b0, 1'b1, 1'b0, 0);
    run(5, 1, 3, 1'b0, 1'b0, 1'b0, 100);
    run(4, 3, 2, 1'b1, 1'b0, 1'b0, 100);
    run(4, 1, 4, 1'b1, 1'b0, 1'b0, 50);
    run(2, 2, 1, 1'b0, 1'b0, 1'b0, 100);
    run(16, 2, 3, 1'b0, 1'b0, 1'b0, 30);
    run(3, 8, 4, 1'b1, 1'b0, 1'b0, 70);

    // Manufacturing: register base and overrides by run pattern
    for (int unsigned trial = 0; trial < 12; trial++) begin
      run($urandom_range(1, 3), $urandom_range(1, 4), $urandom_range(1, 3), 1'b0, 1'b0, 1'b1, 0);
    end

    // Resets in mid-run, each followed by a fresh run
    for (int unsigned trial = 0; trial < 12; trial++) begin
      fork
        begin : traffic
          run($urandom_range(2, 5), $urandom_range(1, 4), $urandom_range(1, 6), $urandom_range(0, 1
              ) == 1, 1'b0, $urandom_range(0, 3) == 0, 60);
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
      run($urandom_range(1, 3), $urandom_range(1, 3), $urandom_range(1, 4), 1'b0, 1'b1, 1'b0, 60);
    end

    $display(
        "tb_xmask: %0d sample checks, %0d BIST and %0d manufacturing pattern starts overridden",
        sample_check_count, override_check_count, mfg_override_check_count);
    if (sample_check_count == 0 || override_check_count < 50 || mfg_override_check_count < 5) begin
      report_error("too few checks");
    end
    if (error_count != 0) begin
      $display("FAIL: %0d errors", error_count);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
