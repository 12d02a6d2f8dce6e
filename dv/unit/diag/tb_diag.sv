// Diagnostics unit testbench
//
// We play diagnostic re-runs into uvl_diag: masked responses of 512 chains
// per shift, reduced to the 32 group parities that uvl_compact delivers, the
// pattern signature from the MISR and the table word from uvl_store. The
// expected group parities are counted again from the raw responses, and a
// model of the fail FIFO, the drop count and the masks follows the rules of
// the interface specification (a read of FIFO_POP sees the FIFO before a
// push in the same cycle). Pops come at random and at every offset around a
// push, with the FIFO empty and full.
module tb_diag;
  import uvl_pkg::*;

  bind uvl_diag uvl_cover_diag u_cover_diag (.*);
  bind uvl_diag uvl_diag_check u_diag_check (.*);
  bind uvl_fifo uvl_fifo_check #(.DEPTH(DEPTH)) u_fifo_check (.*);

  /* verilator lint_off BLKSEQ */

  localparam int unsigned ClkHalfPeriod = 1562;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned RandomReruns = 60;

  // Cycles from the signature's sig_valid to the push, the unit's own latency
  localparam int unsigned PushLatency = 2;

  logic        clk;
  logic        rst_n;
  int unsigned seed;
  int unsigned error_count;
  int unsigned check_count;
  int unsigned cycle_count;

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

  task automatic report_error(input string message);
    error_count++;
    $display("ERROR at cycle %0d: %s", cycle_count, message);
    if (error_count > 20) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endtask

  task automatic expect_true(input bit condition, input string message);
    check_count++;
    if (!condition) report_error(message);
  endtask

  // Unit under test
  cmd_t          cmd;
  misr_guard_t   misr_sig;
  compact_diag_t parity_in;
  access_diag_t  pop_in;
  guard_diag_t   guard_in;
  store_diag_t   word_in;
  diag_access_t  status;

  uvl_diag dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .access_unit_cmd    (cmd),
      .misr_guard_sig     (misr_sig),
      .compact_diag_parity(parity_in),
      .access_diag_pop    (pop_in),
      .guard_diag_ctrl    (guard_in),
      .store_diag_word    (word_in),
      .diag_access_status (status)
  );

  // Model
  // Updated at each edge from the inputs of the cycle that ends there.
  fail_entry_t                         model_fifo          [                $];
  int unsigned                         model_dropped;
  logic        [NUM_INTERVALS_MAX-1:0] model_rerun;
  logic        [NUM_INTERVALS_MAX-1:0] model_clean;
  logic        [NUM_INTERVALS_MAX-1:0] model_no_table;
  bit                                  model_pattern_failed[NUM_INTERVALS_MAX];

  // Results waiting for their push cycle
  typedef struct {
    int unsigned delay;
    fail_entry_t entry;
    bit          fail;
    bit          first;
    bit          last;
  } pending_t;

  pending_t    model_pending   [                $];

  // Expected results of the patterns played, filled by the stimulus
  fail_entry_t expected_entry  [NUM_INTERVALS_MAX] [PATTERNS_MAX];
  bit          expected_fail   [NUM_INTERVALS_MAX] [PATTERNS_MAX];

  int unsigned pops_checked;
  int unsigned pushes_seen;
  int unsigned same_cycle_pops;
  bit          check_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_fifo.delete();
      model_pending.delete();
      model_dropped  = 0;
      model_rerun    = '0;
      model_clean    = '0;
      model_no_table = '0;
    end else begin
      pending_t    result;
      fail_entry_t read_value;

      // Read of FIFO_POP against the FIFO before any push of this cycle
      if (pop_in.pop) begin
        read_value = model_fifo.size() != 0 ? model_fifo[0] : '0;
        expect_true(status.head.groups == read_value.groups, $sformatf(
                    "pop read %h, expected %h", status.head.groups, read_value.groups));
        expect_true(status.head == read_value, "pop sees the expected head entry");
        if (model_fifo.size() != 0) void'(model_fifo.pop_front());
        pops_checked++;
      end

      // Push of a compared pattern
      if (model_pending.size() != 0 && model_pending[0].delay == 1) begin
        result = model_pending.pop_front();
        if (pop_in.pop) same_cycle_pops++;
        if (result.fail) begin
          pushes_seen++;
          if (model_fifo.size() < FAIL_FIFO_DEPTH) model_fifo.push_back(result.entry);
          else if (model_dropped != 16'hFFFF) model_dropped++;
        end
        if (result.first) model_pattern_failed[result.entry.interval] = 1'b0;
        if (result.fail) model_pattern_failed[result.entry.interval] = 1'b1;
        if (result.last && !guard_in.exit_run) begin
          model_rerun[result.entry.interval] = 1'b1;
          model_clean[result.entry.interval] = !model_pattern_failed[result.entry.interval];
        end
      end
      foreach (model_pending[index]) model_pending[index].delay--;

      // Signature of a re-run pattern
      if (misr_sig.sig_valid && misr_sig.tag.unload_valid && misr_sig.tag.diag) begin
        result.delay = PushLatency - 1;
        result.entry = expected_entry[misr_sig.tag.interval][misr_sig.tag.pattern];
        result.fail  = expected_fail[misr_sig.tag.interval][misr_sig.tag.pattern];
        result.first = misr_sig.tag.pattern_first;
        result.last  = misr_sig.tag.pattern_last;
        model_pending.push_back(result);
      end

      if (guard_in.no_table) model_no_table[guard_in.interval] = 1'b1;

      if (cmd.log_clear) begin
        model_fifo.delete();
        model_dropped  = 0;
        model_rerun    = '0;
        model_clean    = '0;
        model_no_table = '0;
      end
    end
  end

  // Status against the model, half a cycle after each edge
  always @(negedge clk) begin
    if (rst_n && check_enable) begin
      expect_true(status.count == FAIL_COUNT_W'(model_fifo.size()), $sformatf(
                  "count %0d, expected %0d", status.count, model_fifo.size()));
      expect_true(status.head_valid == (model_fifo.size() != 0), "head valid");
      if (model_fifo.size() != 0) begin
        expect_true(status.head == model_fifo[0], $sformatf(
                    "head %0d/%0d/%h, expected %0d/%0d/%h",
                    status.head.interval,
                    status.head.pattern,
                    status.head.groups,
                    model_fifo[0].interval,
                    model_fifo[0].pattern,
                    model_fifo[0].groups
                    ));
      end else begin
        expect_true(status.head == '0, "head is zero when the FIFO is empty");
      end
      expect_true(status.dropped == FAIL_DROP_W'(model_dropped), $sformatf(
                  "dropped %0d, expected %0d", status.dropped, model_dropped));
      expect_true(status.rerun == model_rerun, $sformatf(
                  "rerun %h, expected %h", status.rerun, model_rerun));
      expect_true(status.clean == model_clean, $sformatf(
                  "clean %h, expected %h", status.clean, model_clean));
      expect_true(status.no_table == model_no_table, $sformatf(
                  "no_table %h, expected %h", status.no_table, model_no_table));
    end
  end

  // Stimulus
  bit          random_pops;
  int unsigned pop_percent;

  task automatic drive_idle();
    cmd                = '0;
    misr_sig           = '0;
    misr_sig.signature = {$urandom, $urandom};
    parity_in          = '0;
    parity_in.parity   = $urandom;
    parity_in.tag      = win_tag_t'($urandom);
    guard_in           = '0;
    word_in            = '0;
    word_in.word       = {$urandom, $urandom};
    pop_in             = '0;
  endtask

  // One clock: strobes last one cycle, random pops ride on any cycle
  task automatic step();
    @(negedge clk);
    cmd.log_clear      = 1'b0;
    misr_sig.sig_valid = 1'b0;
    parity_in.valid    = 1'b0;
    guard_in.no_table  = 1'b0;
    word_in.valid      = 1'b0;
    pop_in.pop         = random_pops && ($urandom_range(0, 99) < pop_percent);
  endtask

  task automatic steps(input int unsigned count);
    repeat (count) step();
  endtask

  // Pattern data, prepared before the table word goes out
  // Responses are kept in two module-level buffers, picked by the pattern's
  // low bit, so no large array is ever copied.
  localparam int unsigned MaxShifts = 24;

  typedef struct {
    logic [MISR_W-1:0]     signature;
    logic [OTP_DATA_W-1:0] word;
  } pattern_data_t;

  logic [NUM_CHAINS-1:0] response[2][MaxShifts];

  // Group parity counted over every response bit of the pattern
  function automatic logic [NUM_DIAG_GROUPS-1:0] count_parity(input int unsigned buffer,
                                                              input int unsigned shift_len);
    logic        [NUM_DIAG_GROUPS-1:0] parity;
    int unsigned                       ones;
    int unsigned                       chain;
    parity = '0;
    for (int unsigned shift = 0; shift < shift_len; shift++) begin
      for (chain = 0; chain < NUM_CHAINS; chain++) begin
        ones = int'(response[buffer][shift][chain]);
        parity[chain/DIAG_GROUP_W] ^= 1'(ones);
      end
    end
    return parity;
  endfunction

  // What uvl_compact delivers for one shift
  function automatic logic [NUM_DIAG_GROUPS-1:0] shift_parity(input int unsigned buffer,
                                                              input int unsigned shift);
    logic [NUM_DIAG_GROUPS-1:0] parity;
    logic [     NUM_CHAINS-1:0] bits;
    bits = response[buffer][shift];
    for (int unsigned group = 0; group < NUM_DIAG_GROUPS; group++) begin
      parity[group] = ^bits[group*DIAG_GROUP_W+:DIAG_GROUP_W];
    end
    return parity;
  endfunction

  // Fault kinds of a pattern: 0 none, 1 groups only, 2 signature only, 3 both
  function automatic pattern_data_t make_pattern(
      input int unsigned interval, input int unsigned pattern, input int unsigned shift_len,
      input int unsigned fault);
    pattern_data_t                       data;
    logic          [NUM_DIAG_GROUPS-1:0] parity;
    logic          [NUM_DIAG_GROUPS-1:0] group_flips;
    logic          [               31:0] signature_flips;
    int unsigned                         buffer;
    buffer = pattern % 2;
    for (int unsigned shift = 0; shift < shift_len; shift++) begin
      for (int unsigned word = 0; word < NUM_CHAINS / 32; word++) begin
        response[buffer][shift][word*32+:32] = $urandom;
      end
    end
    data.signature  = {$urandom, $urandom};
    parity          = count_parity(buffer, shift_len);
    group_flips     = '0;
    signature_flips = '0;
    if (fault == 1 || fault == 3) begin
      while (group_flips == '0) group_flips = $urandom & $urandom;
    end
    if (fault == 2 || fault == 3) begin
      signature_flips[$urandom_range(0, 31)] = 1'b1;
    end
    data.word = {
      parity ^ group_flips, data.signature[31:0] ^ data.signature[63:32] ^ signature_flips
    };
    expected_entry[interval][pattern].interval = INTERVAL_W'(interval);
    expected_entry[interval][pattern].pattern = PATTERN_W'(pattern);
    expected_entry[interval][pattern].groups = group_flips;
    expected_fail[interval][pattern] = fault != 0;
    return data;
  endfunction

  task automatic send_word(input int unsigned interval, input int unsigned pattern,
                           input logic [OTP_DATA_W-1:0] word);
    word_in.valid    = 1'b1;
    word_in.interval = INTERVAL_W'(interval);
    word_in.pattern  = PATTERN_W'(pattern);
    word_in.word     = word;
  endtask

  // One diagnostic re-run, with the next pattern's word sent during each
  // unload as uvl_store does, and normal traffic mixed in the gaps
  task automatic run_rerun(input int unsigned interval, input int unsigned patterns,
                           input int unsigned shift_len, input int unsigned fail_percent,
                           input int unsigned max_gap, input int unsigned capture_gap,
                           input int cut_pattern = -1, input int exit_offset = -1);
    pattern_data_t current;
    pattern_data_t next;
    int unsigned   word_shift;
    int unsigned   shifts;
    current = make_pattern(interval, 0, shift_len,
                           $urandom_range(0, 99) < fail_percent ? $urandom_range(1, 3) : 0);
    send_word(interval, 0, current.word);
    step();
    steps($urandom_range(0, 3));
    for (int unsigned pattern = 0; pattern < patterns; pattern++) begin
      if (pattern + 1 < patterns) begin
        next = make_pattern(
            interval,
            pattern + 1,
            shift_len,
            $urandom_range(
                0, 99
            ) < fail_percent ? $urandom_range(
                1, 3) : 0
        );
      end
      word_shift = $urandom_range(0, shift_len - 1);
      // An abort or a BIST fault stops the windows at a slot boundary, so the
      // cut pattern never reaches its last shift or its signature
      shifts     = int'(pattern) == cut_pattern ? $urandom_range(0, shift_len - 1) : shift_len;
      for (int unsigned shift = 0; shift < shifts; shift++) begin
        parity_in.valid             = 1'b1;
        parity_in.parity            = shift_parity(pattern % 2, shift);
        parity_in.tag               = '0;
        parity_in.tag.unload_valid  = 1'b1;
        parity_in.tag.diag          = 1'b1;
        parity_in.tag.interval      = INTERVAL_W'(interval);
        parity_in.tag.pattern       = PATTERN_W'(pattern);
        parity_in.tag.pattern_first = pattern == 0;
        parity_in.tag.pattern_last  = pattern == patterns - 1;
        parity_in.tag.slot_first    = shift == 0;
        parity_in.tag.slot_last     = shift == shift_len - 1;
        if (shift == word_shift && pattern + 1 < patterns) begin
          send_word(interval, pattern + 1, next.word);
        end
        step();
        // The signature follows the last fold by one cycle, as the MISR gives it
        if (shift == shift_len - 1) begin
          misr_sig.sig_valid = 1'b1;
          misr_sig.signature = current.signature;
          misr_sig.tag       = parity_in.tag;
          parity_in.valid    = 1'b0;
          // Exit order from the guard, counted from the last signature
          if (pattern == patterns - 1 && exit_offset >= 0) begin
            for (int offset = 0; offset <= exit_offset; offset++) begin
              if (offset == exit_offset) guard_in.exit_run = 1'b1;
              step();
            end
          end else begin
            step();
          end
        end else begin
          repeat ($urandom_range(
              0, max_gap
          )) begin
            // Gaps carry words that must not fold: not valid, unload-invalid
            // or outside a re-run
            parity_in.valid            = 1'($urandom_range(0, 1));
            parity_in.parity           = $urandom;
            parity_in.tag.unload_valid = 1'($urandom_range(0, 1));
            parity_in.tag.diag         = !parity_in.tag.unload_valid;
            step();
          end
        end
      end
      parity_in.valid = 1'b0;
      steps(capture_gap);
      if (int'(pattern) == cut_pattern) break;
      current = next;
    end
  endtask

  // A normal interval around a re-run: signatures without the diag bit
  task automatic run_normal(input int unsigned interval, input int unsigned patterns);
    for (int unsigned pattern = 0; pattern < patterns; pattern++) begin
      parity_in.valid            = 1'b1;
      parity_in.parity           = $urandom;
      parity_in.tag              = '0;
      parity_in.tag.unload_valid = 1'b1;
      parity_in.tag.slot_first   = 1'b1;
      parity_in.tag.slot_last    = 1'b1;
      step();
      misr_sig.sig_valid        = 1'b1;
      misr_sig.tag              = parity_in.tag;
      misr_sig.tag.interval     = INTERVAL_W'(interval);
      misr_sig.tag.pattern      = PATTERN_W'(pattern);
      misr_sig.tag.pattern_last = pattern == patterns - 1;
      parity_in.valid           = 1'b0;
      step();
      steps(4);
    end
  endtask

  task automatic log_clear();
    step();
    cmd.log_clear = 1'b1;
    step();
    step();
    expect_true(status == '0, "LOG_CLEAR leaves the FIFO, the count and the masks at zero");
  endtask

  task automatic drain_pops();
    random_pops = 1'b0;
    steps(4);
    while (status.head_valid) begin
      pop_in.pop = 1'b1;
      step();
    end
    steps(2);
  endtask

  // Pops at every offset around one push, with the FIFO empty or full
  task automatic same_cycle_case(input bit full, input int offset);
    pattern_data_t data;
    int unsigned   interval;
    random_pops = 1'b0;
    log_clear();
    interval = 5;
    if (full) begin
      // Sixteen failing single-shift patterns fill the FIFO
      run_rerun(3, FAIL_FIFO_DEPTH, 1, 100, 0, 4);
      steps(4);
      expect_true(status.count == FAIL_COUNT_W'(FAIL_FIFO_DEPTH), "FIFO full before the case");
    end
    data = make_pattern(interval, 0, 1, 1);
    send_word(interval, 0, data.word);
    step();
    parity_in.valid             = 1'b1;
    parity_in.parity            = shift_parity(0, 0);
    parity_in.tag               = '0;
    parity_in.tag.unload_valid  = 1'b1;
    parity_in.tag.diag          = 1'b1;
    parity_in.tag.interval      = INTERVAL_W'(interval);
    parity_in.tag.pattern_first = 1'b1;
    parity_in.tag.pattern_last  = 1'b1;
    parity_in.tag.slot_first    = 1'b1;
    parity_in.tag.slot_last     = 1'b1;
    step();
    parity_in.valid    = 1'b0;
    misr_sig.sig_valid = 1'b1;
    misr_sig.signature = data.signature;
    misr_sig.tag       = parity_in.tag;
    // The pop lands offset cycles after the push cycle
    for (int cycle = 0; cycle <= int'(PushLatency) + 3; cycle++) begin
      if (cycle == int'(PushLatency) - 1 + offset) pop_in.pop = 1'b1;
      step();
    end
    steps(2);
  endtask

  initial begin
    seed         = 1;
    error_count  = 0;
    check_count  = 0;
    pops_checked = 0;
    pushes_seen  = 0;
    random_pops  = 1'b0;
    pop_percent  = 5;
    check_enable = 1'b1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_diag: seed %0d", seed);
    rst_n = 1'b0;
    drive_idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Directed: a clean re-run, then one where every pattern fails
    run_rerun(2, 4, 5, 0, 1, 6);
    steps(4);
    expect_true(status.rerun == 16'h0004 && status.clean == 16'h0004, "clean re-run of interval 2");
    run_rerun(7, 3, 9, 100, 2, 5);
    steps(4);
    expect_true(status.count == 3 && status.clean == 16'h0004, "three failing patterns logged");

    // The single-bit kinds: groups only, signature only
    for (int unsigned fault = 1; fault <= 3; fault++) begin
      pattern_data_t data;
      data = make_pattern(9, 0, 3, fault);
      send_word(9, 0, data.word);
      step();
      for (int unsigned shift = 0; shift < 3; shift++) begin
        parity_in.valid             = 1'b1;
        parity_in.parity            = shift_parity(0, shift);
        parity_in.tag               = '0;
        parity_in.tag.unload_valid  = 1'b1;
        parity_in.tag.diag          = 1'b1;
        parity_in.tag.interval      = 4'd9;
        parity_in.tag.pattern_first = 1'b1;
        parity_in.tag.pattern_last  = 1'b1;
        parity_in.tag.slot_first    = shift == 0;
        parity_in.tag.slot_last     = shift == 2;
        step();
      end
      parity_in.valid    = 1'b0;
      misr_sig.sig_valid = 1'b1;
      misr_sig.signature = data.signature;
      misr_sig.tag       = parity_in.tag;
      step();
      steps(4);
    end
    expect_true(status.rerun[9] && !status.clean[9], "interval 9 re-run with failures");

    // Signatures outside a re-run and a no-table strobe
    run_normal(10, 3);
    guard_in.no_table = 1'b1;
    guard_in.interval = 4'd12;
    step();
    steps(2);
    expect_true(status.no_table == 16'h1000, "no table for interval 12");
    drain_pops();
    log_clear();

    // Full FIFO drops and counts, pops make room again
    run_rerun(4, 24, 2, 100, 0, 4);
    steps(4);
    expect_true(status.count == FAIL_COUNT_W'(FAIL_FIFO_DEPTH) && status.dropped == 8,
                "24 fails into 16 entries: 8 dropped");
    drain_pops();
    run_rerun(5, 3, 2, 100, 0, 4);
    steps(4);
    expect_true(status.count == 3 && status.dropped == 8, "room again after the pops");
    log_clear();

    // Saturating drop count, sped up by forcing it near the top
    run_rerun(6, 16, 1, 100, 0, 4);
    steps(4);
    check_enable = 1'b0;
    force dut.diag_dropped_q = 16'hFFFD;
    model_dropped = 16'hFFFD;
    step();
    release dut.diag_dropped_q;
    step();
    check_enable = 1'b1;
    run_rerun(6, 5, 1, 100, 0, 4);
    steps(4);
    expect_true(status.dropped == 16'hFFFF, "drop count saturates at 0xFFFF");
    log_clear();

    // A read of FIFO_POP and a push in one cycle, and around it
    same_cycle_pops = 0;
    for (int offset = -1; offset <= 1; offset++) begin
      same_cycle_case(1'b0, offset);
      same_cycle_case(1'b1, offset);
    end
    expect_true(same_cycle_pops == 2, $sformatf(
                "%0d pops met a push in the same cycle, expected 2", same_cycle_pops));
    drain_pops();
    log_clear();

    // Re-runs that an abort or a BIST fault cuts short set neither bit and
    // keep their entries. Each cut comes in a different pattern, the last one
    // included, and a later full re-run of the same interval is judged on its
    // own patterns only.
    for (int cut = 0; cut < 4; cut++) begin
      run_rerun(11, 4, 6, 100, 1, 5, cut);
      steps(4);
      expect_true(!status.rerun[11] && !status.clean[11], $sformatf(
                  "re-run cut in pattern %0d sets neither bit", cut));
      expect_true(
          status.count == FAIL_COUNT_W'(cut), $sformatf(
          "re-run cut in pattern %0d keeps its %0d entries, count %0d", cut, cut, status.count));
      if (cut == 1) begin
        expect_true(status.head.interval == 4'd11 && status.head.pattern == '0,
                    "the kept entry is pattern 0 of the cut re-run");
      end
      drain_pops();
      log_clear();
    end
    run_rerun(13, 3, 4, 100, 0, 4, 2);
    run_rerun(13, 3, 4, 0, 0, 4);
    steps(4);
    expect_true(status.rerun[13] && status.clean[13] && status.count == 2,
                "a clean re-run after a cut one of the same interval is clean");
    run_rerun(14, 2, 3, 0, 0, 4, 1);
    steps(4);
    expect_true(!status.rerun[14] && !status.clean[14] && status.count == 2,
                "a clean re-run cut in its last pattern sets neither bit");
    drain_pops();
    log_clear();

    // With one shift per pattern the last unload can end after the exit order.
    // An exit in force when the last result is taken, one cycle after its
    // signature, leaves both bits clear, and a later one does not.
    for (int offset = 0; offset < 3; offset++) begin
      for (int shift_len = 1; shift_len <= 2; shift_len++) begin
        run_rerun(6, 3, shift_len, 0, 0, 4, -1, offset);
        steps(4);
        expect_true(status.rerun[6] == (offset == 2) && status.clean[6] == (offset == 2), $sformatf(
                    "exit %0d cycles after the last signature, L = %0d: rerun %0b clean %0b",
                    offset,
                    shift_len,
                    status.rerun[6],
                    status.clean[6]
                    ));
        guard_in.exit_run = 1'b0;
        log_clear();
      end
    end

    // Random re-runs with random pops and gaps
    random_pops = 1'b1;
    for (int unsigned rerun = 0; rerun < RandomReruns; rerun++) begin
      pop_percent = $urandom_range(0, 8);
      if ($urandom_range(0, 3) == 0) run_normal($urandom_range(0, 15), $urandom_range(1, 3));
      if ($urandom_range(0, 5) == 0) begin
        guard_in.no_table = 1'b1;
        guard_in.interval = INTERVAL_W'($urandom_range(0, 15));
        step();
      end
      run_rerun($urandom_range(0, 15), $urandom_range(1, 12), $urandom_range(1, 20), $urandom_range(
                0, 100), $urandom_range(0, 2), $urandom_range(4, 9));
      if ($urandom_range(0, 9) == 0) log_clear();
    end
    steps(6);

    // Reset in mid re-run, then a re-run right after it
    random_pops = 1'b0;
    fork
      run_rerun(8, 6, 4, 100, 1, 5);
      begin
        steps($urandom_range(10, 30));
        rst_n = 1'b0;
      end
    join
    steps(2);
    expect_true(status == '0, "rst_n clears the FIFO and the masks");
    rst_n = 1'b1;
    run_rerun(1, 2, 3, 100, 0, 4);
    steps(6);
    expect_true(status.rerun == 16'h0002 && status.count == 2, "re-run right after reset");

    $display("tb_diag: %0d checks, %0d pops checked, %0d fails pushed, %0d errors", check_count,
             pops_checked, pushes_seen, error_count);
    if (pushes_seen == 0 || pops_checked == 0) report_error("nothing was pushed or popped");
    if (error_count != 0) begin
      $display("FAIL");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
