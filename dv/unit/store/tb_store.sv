// uvl_store unit testbench
//
// A behavioural OTP answers with random latency and encodes every word with
// its own SECDED encoder, and can corrupt words, fail reads, answer when
// nothing is outstanding and fault an address bit. A consumer model starts
// runs and releases stages after random delays. Every presented record is
// compared field by field with the image, every request address with the
// expected fetch order, and otp_wait with the outstanding read seen at the port.
//
// The override phases replace the consumer with a window model of the
// sequencer: it names the next unloaded pattern, waits for unload_ready
// before each window and for the record at each interval, and samples the
// unload with the tag. A stage model follows the pushes and clears into the
// X-mask stage, and at every pattern start the stage must hold exactly the
// image's entries of that pattern, and in a diagnostic re-run the table word
// of that pattern must come out one cycle later.
module tb_store;
  timeunit 1ps; timeprecision 1ps;
  import uvl_pkg::*;

  localparam int unsigned ClkHalfPeriod = 1562;
  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned CodeBits = 72;
  localparam int unsigned RecordWords = 12;
  localparam int unsigned NumRecords = 16;
  localparam int unsigned CaseTimeout = 20_000;

  // Clock, reset, seed
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle_count = 0;
  int unsigned     seed = 1;
  int unsigned     error_count = 0;

  always #(ClkHalfPeriod) clk = ~clk;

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

  // Device under test
  seq_store_t                       seq_store_ctrl;
  logic                             ctrl_start;
  logic                             ctrl_stop;
  logic                             ctrl_restart;
  logic           [ INTERVAL_W-1:0] ctrl_first;
  logic           [ INTERVAL_W-1:0] ctrl_last;
  logic                             ctrl_release;
  logic                             ctrl_diag;
  unload_next_t                     ctrl_unload_next;
  cfg_len_t                         store_len_cfg;
  cfg_len_t                         access_store_len;
  seq_unload_t                      seq_unload_tag;
  store_xmask_t                     store_xmask_stage;
  store_diag_t                      store_diag_word;
  logic                             otp_req;
  logic           [ OTP_ADDR_W-1:0] otp_addr;
  logic                             otp_rvalid;
  logic           [ OTP_DATA_W-1:0] otp_rdata;
  logic           [OTP_CHECK_W-1:0] otp_rcheck;
  logic                             otp_rerror;
  store_seq_t                       store_seq_record;
  record_head_t                     store_guard_record;
  logic           [     RING_W-1:0] store_prpg_seed;
  logic           [ NUM_CHAINS-1:0] store_xmask_base;
  store_guard_t                     store_guard_status;
  store_state_e                     store_guard_state;
  decomp_store_t                    decomp_store_pop;
  store_stream_t                    store_decomp_stream;
  stream_status_t                   store_access_stream;
  logic                             ctrl_stream_flush;

  uvl_store u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_store_ctrl     (seq_store_ctrl),
      .access_store_len   (access_store_len),
      .seq_unload_tag     (seq_unload_tag),
      .decomp_store_pop   (decomp_store_pop),
      .otp_req            (otp_req),
      .otp_addr           (otp_addr),
      .otp_rvalid         (otp_rvalid),
      .otp_rdata          (otp_rdata),
      .otp_rcheck         (otp_rcheck),
      .otp_rerror         (otp_rerror),
      .store_seq_record   (store_seq_record),
      .store_guard_record (store_guard_record),
      .store_prpg_seed    (store_prpg_seed),
      .store_xmask_base   (store_xmask_base),
      .store_guard_status (store_guard_status),
      .store_guard_state  (store_guard_state),
      .store_xmask_stage  (store_xmask_stage),
      .store_diag_word    (store_diag_word),
      .store_decomp_stream(store_decomp_stream),
      .store_access_stream(store_access_stream)
  );

  bind uvl_store uvl_store_check u_store_check (.*);
  bind uvl_store_table uvl_store_table_check u_store_table_check (.*);
  bind uvl_store_stream uvl_store_stream_check u_store_stream_check (.*);

  assign seq_store_ctrl = '{
          start: ctrl_start,
          restart: ctrl_restart,
          stop: ctrl_stop,
          first_index: ctrl_first,
          release_stage: ctrl_release,
          diag: ctrl_diag,
          unload_next: ctrl_unload_next,
          stream_flush: ctrl_stream_flush
      };

  // The last interval comes from the configuration, which a run never changes
  always_comb begin
    access_store_len               = store_len_cfg;
    access_store_len.interval_last = ctrl_last;
  end

  // SECDED encoder
  function automatic logic [OTP_CHECK_W-1:0] secded_check(input logic [OTP_DATA_W-1:0] data);
    logic        [OTP_CHECK_W-1:0] check;
    int unsigned                   k;
    check = '0;
    k     = 0;
    for (int unsigned position = 1; position < CodeBits; position++) begin
      if ((position & (position - 1)) != 0) begin
        for (int unsigned m = 0; m < 7; m++) begin
          if (((position >> m) & 1) == 1) begin
            check[m] = check[m] ^ data[k];
          end
        end
        k++;
      end
    end
    check[7] = (^data) ^ (^check[6:0]);
    return check;
  endfunction

  // OTP image and faults
  logic        [OTP_DATA_W-1:0] image                [int unsigned];
  logic        [  CodeBits-1:0] flip_mask            [int unsigned];
  bit                           rerror_at            [int unsigned];
  logic        [OTP_ADDR_W-1:0] stuck_zero_mask = '0;
  int unsigned                  latency_min = 1;
  int unsigned                  latency_max = 6;
  int unsigned                  next_latency = 0;
  bit                           stray_enable = 1'b0;

  function automatic int unsigned record_addr(input int unsigned index, input int unsigned word);
    return 16 * (index + 1) + word;
  endfunction

  function automatic logic [OTP_DATA_W-1:0] header_word(
      input logic [31:0] magic, input logic [7:0] version, input logic [4:0] count);
    logic [OTP_DATA_W-1:0] word;
    word        = '0;
    word[63:32] = magic;
    word[31:24] = version;
    word[20:16] = count;
    return word;
  endfunction

  task automatic build_image(input int unsigned count);
    logic [OTP_DATA_W-1:0] control;
    image.delete();
    flip_mask.delete();
    rerror_at.delete();
    stuck_zero_mask = '0;
    image[0]        = header_word(32'h5556_4C42, 8'h01, 5'(count));
    for (int unsigned r = 0; r < NumRecords; r++) begin
      control                  = {$urandom(), $urandom()};
      control[3:0]             = 4'(r);
      control[7:4]             = '0;
      control[15:13]           = 3'($urandom_range(0, 6));
      control[23:19]           = '0;
      control[31:24]           = '0;
      image[record_addr(r, 0)] = control;
      for (int unsigned w = 1; w < RecordWords - 1; w++) begin
        image[record_addr(r, w)] = {$urandom(), $urandom()};
      end
      image[record_addr(r, RecordWords-1)] = {48'h0, 16'($urandom())};
    end
  endtask

  // OTP model and port monitor
  bit                           model_pending;
  int unsigned                  model_wait;
  logic        [OTP_ADDR_W-1:0] model_addr;
  bit                           port_pending;
  int unsigned                  read_count;

  task automatic drive_response(input logic [OTP_ADDR_W-1:0] addr);
    logic [OTP_DATA_W-1:0] data;
    logic [  CodeBits-1:0] code;
    data = image.exists(addr) ? image[addr] : {$urandom(), $urandom()};
    code = {secded_check(data), data};
    if (flip_mask.exists(addr)) begin
      code = code ^ flip_mask[addr];
    end
    otp_rvalid <= 1'b1;
    otp_rdata  <= code[OTP_DATA_W-1:0];
    otp_rcheck <= code[CodeBits-1:OTP_DATA_W];
    otp_rerror <= rerror_at.exists(addr) ? rerror_at[addr] : 1'b0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_pending = 1'b0;
      port_pending  = 1'b0;
      otp_rvalid <= 1'b0;
    end else begin
      // otp_wait high exactly from the request cycle to the answer cycle
      if (store_guard_status.otp_wait !== (otp_req || port_pending)) begin
        report_error(
            $sformatf(
            "otp_wait %0b, outstanding %0b", store_guard_status.otp_wait, otp_req || port_pending));
      end
      if (otp_req && port_pending && !otp_rvalid) begin
        report_error("second read while one is outstanding");
      end
      if (otp_rvalid && port_pending) begin
        port_pending = 1'b0;
      end
      if (otp_req) begin
        port_pending = 1'b1;
        read_count++;
      end

      otp_rvalid <= 1'b0;
      otp_rdata  <= {$urandom(), $urandom()};
      otp_rcheck <= 8'($urandom());
      otp_rerror <= 1'($urandom());
      if (otp_req) begin
        model_pending = 1'b1;
        model_addr    = otp_addr & ~stuck_zero_mask;
        if (next_latency != 0) begin
          model_wait   = next_latency;
          next_latency = 0;
        end else begin
          model_wait = $urandom_range(latency_min, latency_max);
        end
      end
      if (model_pending) begin
        model_wait--;
        if (model_wait == 0) begin
          drive_response(model_addr);
          model_pending = 1'b0;
        end
      end else if (stray_enable && !otp_req && ($urandom_range(0, 7) == 0)) begin
        drive_response(16'($urandom_range(0, 16'h00FF)));
      end
    end
  end

  // Expected fetch order
  bit          expect_header;
  int unsigned expect_index;
  int unsigned expect_word;
  int unsigned fetch_started;
  int unsigned fetch_released;

  localparam int unsigned TableBase = 'h1000;
  localparam int unsigned TableStride = 'h0200;
  localparam int unsigned DiagBase = 'h4000;
  localparam int unsigned DiagStride = 'h0100;

  int unsigned table_expect[$];
  int unsigned diag_expect [$];

  always @(posedge clk) begin
    if (rst_n && otp_req && !expect_header && otp_addr >= TableBase) begin
      if (otp_addr >= DiagBase) begin
        if (diag_expect.size() == 0 || otp_addr != 16'(diag_expect[0])) begin
          report_error($sformatf("diagnostic read 0x%04x out of order", otp_addr));
        end else begin
          void'(diag_expect.pop_front());
        end
      end else begin
        if (table_expect.size() == 0 || otp_addr != 16'(table_expect[0])) begin
          report_error($sformatf("table read 0x%04x out of order", otp_addr));
        end else begin
          void'(table_expect.pop_front());
        end
      end
    end else if (rst_n && otp_req) begin
      if (expect_header) begin
        if (otp_addr != 0) begin
          report_error($sformatf("address 0x%04x, expected the header", otp_addr));
        end
        expect_header = 1'b0;
      end else begin
        if (otp_addr != 16'(record_addr(expect_index, expect_word))) begin
          report_error(
              $sformatf(
              "address 0x%04x, expected record %0d word %0d", otp_addr, expect_index, expect_word));
        end
        if (expect_word == 0) begin
          fetch_started++;
          if (fetch_started > fetch_released + 2) begin
            report_error("record fetched with no free stage");
          end
        end
        if (expect_word == RecordWords - 1) begin
          expect_word = 0;
          expect_index++;
        end else begin
          expect_word++;
        end
      end
    end
  end

  // Sequencer model
  bit          consumer_enable;
  int unsigned consumer_next;
  int unsigned consumer_delay_max = 8;
  int unsigned consumer_delay;
  bit          consumer_released;
  int unsigned presented_count;

  task automatic check_head(input int unsigned index);
    logic         [OTP_DATA_W-1:0] control;
    record_head_t                  head;
    logic         [NUM_CHAINS-1:0] mask;
    control = image[record_addr(index, 0)];
    head    = store_guard_record;
    for (int unsigned n = 0; n < 8; n++) begin
      mask[n*64+:64] = image[record_addr(index, 3+n)];
    end
    if (head.index != control[3:0] || head.capture.pulses_a_m1 != control[9:8] ||
        head.capture.pulses_b_m1 != control[11:10] || head.capture.b_first != control[12] ||
        head.capture.stagger != control[15:13] || head.low_toggle != control[18:16] ||
        head.override_count != control[31:24] || head.override_addr != control[47:32] ||
        head.diag_addr != control[63:48]) begin
      report_error($sformatf("record %0d control fields differ", index));
    end
    if (store_prpg_seed != image[record_addr(index, 1)]) begin
      report_error($sformatf("record %0d seed differs", index));
    end
    if (head.signature != image[record_addr(index, 2)]) begin
      report_error($sformatf("record %0d signature differs", index));
    end
    if (store_xmask_base != mask) begin
      report_error($sformatf("record %0d mask differs", index));
    end
    if (head.tp_word != image[record_addr(index, 11)][15:0]) begin
      report_error($sformatf("record %0d test-point word differs", index));
    end
    if (store_seq_record.head.capture != head.capture ||
        store_seq_record.head.low_toggle != head.low_toggle ||
        store_seq_record.head.tp_word != head.tp_word) begin
      report_error($sformatf("record %0d fields toward the sequencer differ", index));
    end
  endtask

  always @(posedge clk) begin
    ctrl_release <= 1'b0;
    if (!rst_n) begin
      consumer_released = 1'b0;
    end else if (consumer_released) begin
      consumer_released = 1'b0;
    end else if (consumer_enable && store_seq_record.head_valid) begin
      if (consumer_delay == 0) begin
        check_head(consumer_next);
        consumer_next++;
        presented_count++;
        fetch_released++;
        ctrl_release <= 1'b1;
        consumer_released = 1'b1;
        consumer_delay    = $urandom_range(0, consumer_delay_max);
      end else begin
        consumer_delay--;
      end
    end
  end

  // Guard-side monitor
  int unsigned corrected_pulses;
  int unsigned uncorrectable_pulses;
  int unsigned bad_header_pulses;
  int unsigned index_error_pulses;
  int unsigned requests_after_error;
  bit          error_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (error_seen && otp_req) begin
        requests_after_error++;
      end
      if (store_guard_status.corrected) corrected_pulses++;
      if (store_guard_status.uncorrectable) uncorrectable_pulses++;
      if (store_guard_status.bad_header) bad_header_pulses++;
      if (store_guard_status.index_error) index_error_pulses++;
      if (store_guard_status.uncorrectable || store_guard_status.bad_header ||
          store_guard_status.index_error) begin
        error_seen = 1'b1;
      end
    end
  end

  // Stimulus helpers
  task automatic clear_counts();
    corrected_pulses     = 0;
    uncorrectable_pulses = 0;
    bad_header_pulses    = 0;
    index_error_pulses   = 0;
    requests_after_error = 0;
    error_seen           = 1'b0;
    presented_count      = 0;
  endtask

  task automatic idle_ctrl();
    ctrl_start        <= 1'b0;
    ctrl_stream_flush <= 1'b0;
    ctrl_stop         <= 1'b0;
    ctrl_restart      <= 1'b0;
    ctrl_diag         <= 1'b0;
    ctrl_first        <= 4'($urandom());
    ctrl_last         <= 4'($urandom());
  endtask

  task automatic send_start(input int unsigned first, input int unsigned last);
    clear_counts();
    ctrl_start <= 1'b1;
    ctrl_first <= 4'(first);
    ctrl_last  <= 4'(last);
    expect_header   = 1'b1;
    expect_index    = first;
    expect_word     = 0;
    fetch_started   = 0;
    fetch_released  = 0;
    consumer_next   = first;
    consumer_enable = 1'b1;
    @(posedge clk);
    idle_ctrl();
  endtask

  task automatic send_restart(input int unsigned first);
    consumer_enable = 1'b0;
    repeat (2) @(posedge clk);
    presented_count = 0;
    ctrl_restart <= 1'b1;
    ctrl_first   <= 4'(first);
    consumer_next = first;
    @(posedge clk);
    idle_ctrl();

    // Requests seen up to the restart's own edge were made before it
    @(negedge clk);
    expect_index    = first;
    expect_word     = 0;
    fetch_started   = 0;
    fetch_released  = 0;
    consumer_enable = 1'b1;
  endtask

  task automatic send_stop();
    ctrl_stop <= 1'b1;
    consumer_enable = 1'b0;
    @(posedge clk);
    idle_ctrl();
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    consumer_enable = 1'b0;
    repeat (cycles) @(posedge clk);
    if (otp_req !== 1'b0 || store_seq_record.head_valid !== 1'b0 ||
        store_guard_status.otp_wait !== 1'b0) begin
      report_error("outputs not at reset values during reset");
    end
    rst_n <= 1'b1;
  endtask

  task automatic wait_presented(input string name, input int unsigned count);
    int unsigned waited;
    waited = 0;
    while (presented_count < count && waited < CaseTimeout) begin
      @(posedge clk);
      waited++;
    end
    if (presented_count < count) begin
      report_error($sformatf("%s: %0d of %0d records presented", name, presented_count, count));
    end
  endtask

  task automatic settle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Runs records first to last and expects them all, clean
  task automatic run_clean(input string name, input int unsigned first, input int unsigned last,
                           input int unsigned expect_corrected);
    send_start(first, last);
    wait_presented(name, last - first + 1);
    settle(60);
    if (store_seq_record.head_valid) begin
      report_error($sformatf("%s: a record past the last one", name));
    end
    if (!store_guard_status.header_ok) begin
      report_error($sformatf("%s: header_ok low", name));
    end
    if (uncorrectable_pulses + bad_header_pulses + index_error_pulses != 0) begin
      report_error($sformatf("%s: unexpected error pulses", name));
    end
    if (corrected_pulses != expect_corrected) begin
      report_error($sformatf(
                   "%s: %0d corrections, expected %0d", name, corrected_pulses, expect_corrected));
    end
    send_stop();
    settle(20);
  endtask

  // Runs into an error at record bad (or the header when bad is -1)
  task automatic run_error(input string name, input int unsigned first, input int unsigned last,
                           input int bad, input int unsigned expect_uncorrectable,
                           input int unsigned expect_bad_header,
                           input int unsigned expect_index_error);
    int unsigned good_records;
    send_start(first, last);
    good_records = (bad < 0) ? 0 : bad - first;
    wait_presented(name, good_records);
    settle(200);
    if (presented_count != good_records) begin
      report_error($sformatf(
                   "%s: %0d records presented, expected %0d", name, presented_count, good_records));
    end
    if (uncorrectable_pulses != expect_uncorrectable || bad_header_pulses != expect_bad_header ||
        index_error_pulses != expect_index_error) begin
      report_error($sformatf(
                   "%s: pulses uncorrectable %0d bad %0d index %0d",
                   name,
                   uncorrectable_pulses,
                   bad_header_pulses,
                   index_error_pulses
                   ));
    end
    if (requests_after_error != 0) begin
      report_error($sformatf("%s: %0d reads after the error", name, requests_after_error));
    end
    if (store_guard_state != STORE_ERROR) begin
      report_error($sformatf("%s: state %b, expected error", name, store_guard_state));
    end
    if (bad < 0 && store_guard_status.header_ok) begin
      report_error($sformatf("%s: header_ok with a bad header", name));
    end
    send_stop();
    settle(20);
  endtask

  function automatic logic [CodeBits-1:0] one_bit(input int unsigned position);
    logic [CodeBits-1:0] mask;
    mask           = '0;
    mask[position] = 1'b1;
    return mask;
  endfunction

  // Override tables and diagnostic words
  localparam int unsigned MaxPatterns = 16;
  localparam int unsigned StallCycles = 30_000;

  int unsigned        exp_count        [NumRecords] [MaxPatterns];
  logic        [ 7:0] exp_groups       [NumRecords] [MaxPatterns];
  logic        [63:0] exp_words        [NumRecords] [MaxPatterns] [8];
  int unsigned        table_size       [NumRecords];
  int unsigned        run_patterns = 1;

  function automatic int unsigned table_addr(input int unsigned index);
    return TableBase + TableStride * index;
  endfunction

  function automatic int unsigned diag_addr(input int unsigned index);
    return DiagBase + DiagStride * index;
  endfunction

  function automatic logic [OTP_DATA_W-1:0] entry_key(input int unsigned pattern,
                                                      input int unsigned group);
    logic [OTP_DATA_W-1:0] word;
    word       = '0;
    word[7:0]  = 8'(pattern);
    word[10:8] = 3'(group);
    return word;
  endfunction

  // Appends one entry to record index's table, and to the expectation if the
  // entry is legal
  task automatic put_entry(input int unsigned index, input int unsigned pattern,
                           input int unsigned group, input bit expected);
    logic [63:0] word;
    word                                           = {$urandom(), $urandom()};
    image[table_addr(index)+2*table_size[index]]   = entry_key(pattern, group);
    image[table_addr(index)+2*table_size[index]+1] = word;
    table_size[index]++;
    image[record_addr(index, 0)][31:24] = 8'(table_size[index]);
    if (expected) begin
      exp_count[index][pattern]++;
      exp_groups[index][pattern][group] = 1'b1;
      exp_words[index][pattern][group]  = word;
    end
  endtask

  task automatic clear_table(input int unsigned index);
    table_size[index]                   = 0;
    image[record_addr(index, 0)][31:24] = '0;
    for (int unsigned p = 0; p < MaxPatterns; p++) begin
      exp_count[index][p]  = 0;
      exp_groups[index][p] = '0;
    end
  endtask

  // Tables of every record: patterns with density percent chance of 1 to
  // most entries, the last pattern always, and a diagnostic table if asked
  task automatic build_tables(input int unsigned patterns, input int unsigned density,
                              input int unsigned most, input bit with_diag);
    run_patterns = patterns;
    for (int unsigned r = 0; r < NumRecords; r++) begin
      table_size[r]                   = 0;
      image[record_addr(r, 0)][31:24] = '0;
      image[record_addr(r, 0)][47:32] = 16'(table_addr(r));
      image[record_addr(r, 0)][63:48] = with_diag ? 16'(diag_addr(r)) : 16'h0000;
      for (int unsigned p = 0; p < MaxPatterns; p++) begin
        exp_count[r][p]  = 0;
        exp_groups[r][p] = '0;
      end
      for (int unsigned p = 0; p < patterns; p++) begin
        int unsigned       count;
        logic        [7:0] used;
        count = 0;
        used  = '0;
        if ($urandom_range(0, 99) < density || p == patterns - 1) begin
          count = $urandom_range(1, most);
        end
        for (int unsigned n = 0; n < count; n++) begin
          int unsigned group;
          do group = $urandom_range(0, 7); while (used[group]);
          used[group] = 1'b1;
          put_entry(r, p, group, 1'b1);
        end
        image[diag_addr(r)+p] = {$urandom(), $urandom()};
      end
    end
  endtask

  // Reads the run should make from the tables, in order
  task automatic expect_tables(input int unsigned first, input int unsigned last,
                               input int diag_index);
    table_expect.delete();
    diag_expect.delete();
    for (int unsigned r = first; r <= last; r++) begin
      for (int unsigned k = 0; k < 2 * table_size[r]; k++) begin
        table_expect.push_back(table_addr(r) + k);
      end
    end
    if (diag_index >= 0 && image[record_addr(diag_index, 0)][63:48] != 0) begin
      for (int unsigned p = 0; p < run_patterns; p++) begin
        diag_expect.push_back(diag_addr(diag_index) + p);
      end
    end
  endtask

  // X-mask stage model, as the push and clear of the bundle define it
  bit                 stage_valid_m;
  int unsigned        stage_key_m;
  logic        [ 7:0] stage_groups_m;
  logic        [63:0] stage_words_m        [8];
  bit                 started_valid_m;
  int unsigned        started_key_m;
  int                 diag_index_m = -1;
  bit                 diag_due_m;
  int unsigned        diag_due_pattern_m;
  int unsigned        diag_check_count;
  int unsigned        start_check_count;
  int unsigned        override_check_count;

  function automatic int unsigned key_of(input int unsigned interval, input int unsigned pattern);
    return interval * 256 + pattern;
  endfunction

  always @(posedge clk) begin
    int unsigned key;
    if (!rst_n || store_xmask_stage.clear) begin
      stage_valid_m  = 1'b0;
      stage_groups_m = '0;
    end else begin
      if (seq_unload_tag.sample && seq_unload_tag.tag.unload_valid &&
          seq_unload_tag.tag.slot_first) begin
        key             = key_of(seq_unload_tag.tag.interval, seq_unload_tag.tag.pattern);
        started_valid_m = 1'b1;
        started_key_m   = key;
        if (stage_valid_m && stage_key_m == key) begin
          stage_valid_m  = 1'b0;
          stage_groups_m = '0;
        end
        if (diag_index_m >= 0 && seq_unload_tag.tag.interval == 4'(diag_index_m)) begin
          diag_due_m         = 1'b1;
          diag_due_pattern_m = seq_unload_tag.tag.pattern;
        end
      end
      if (store_xmask_stage.push) begin
        key = key_of(store_xmask_stage.entry.interval, store_xmask_stage.entry.pattern);
        if (stage_valid_m && stage_key_m != key) begin
          report_error("stage overwritten before its pattern started");
        end
        if (started_valid_m && key <= started_key_m) begin
          report_error("entry pushed after its pattern started");
        end
        if (!stage_valid_m || stage_key_m != key) stage_groups_m = '0;
        stage_valid_m                                 = 1'b1;
        stage_key_m                                   = key;
        stage_groups_m[store_xmask_stage.entry.group] = 1'b1;
        stage_words_m[store_xmask_stage.entry.group]  = store_xmask_stage.entry.word;
      end
    end
  end

  // The diagnostic word of a pattern comes in the cycle after its start
  always @(negedge clk) begin
    if (rst_n) begin
      if (store_diag_word.valid !== diag_due_m) begin
        report_error($sformatf(
                     "diagnostic word valid %b, expected %b", store_diag_word.valid, diag_due_m));
      end else if (diag_due_m) begin
        diag_check_count++;
        if (store_diag_word.interval != 4'(diag_index_m) ||
            store_diag_word.pattern != 8'(diag_due_pattern_m) ||
            store_diag_word.word != image[diag_addr(
                diag_index_m
            )+diag_due_pattern_m]) begin
          report_error($sformatf("diagnostic word of pattern %0d differs", diag_due_pattern_m));
        end
      end
    end
    diag_due_m = 1'b0;
  end


  // Stage content just before the start of pattern (interval, pattern)
  task automatic check_stage(input int unsigned interval, input int unsigned pattern);
    bit held;
    start_check_count++;
    held = stage_valid_m && stage_key_m == key_of(interval, pattern);
    if (exp_count[interval][pattern] == 0) begin
      if (held) report_error($sformatf("stage holds entries for %0d.%0d", interval, pattern));
      return;
    end
    override_check_count++;
    if (!held || stage_groups_m != exp_groups[interval][pattern]) begin
      report_error($sformatf("stage lacks entries of %0d.%0d at its start", interval, pattern));
      return;
    end
    for (int unsigned g = 0; g < 8; g++) begin
      if (exp_groups[interval][pattern][g] &&
          stage_words_m[g] != exp_words[interval][pattern][g]) begin
        report_error($sformatf("stage word of group %0d of %0d.%0d differs", g, interval, pattern));
      end
    end
  endtask

  // Window model of the sequencer
  int unsigned window_waits;
  int unsigned window_wait_max;
  int unsigned record_wait_max;

  task automatic quiet_unload();
    seq_unload_tag.sample = 1'b0;
  endtask

  task automatic tick();
    @(negedge clk);
    quiet_unload();
  endtask

  // Runs the windows of intervals first to last, or stops before window
  // stop_at. Returns early without an error when allow_stall is set and a
  // wait lasts StallCycles.
  task automatic run_windows(input int unsigned first, input int unsigned last,
                             input int unsigned shift_len, input int unsigned stop_at,
                             input bit allow_stall, output bit stalled);
    int unsigned patterns = run_patterns;
    int unsigned windows = (last - first + 1) * patterns + 1;
    int unsigned waited;
    stalled = 1'b0;
    tick();
    for (int unsigned w = 0; w < windows; w++) begin
      int unsigned load_interval = first + w / patterns;
      int unsigned load_pattern = w % patterns;
      int unsigned unload_interval = first + (w - 1) / patterns;
      int unsigned unload_pattern = (w - 1) % patterns;
      if (w == stop_at) return;

      // Decision of the window's first slot
      if (w < windows - 1 && load_pattern == 0) begin
        waited = 0;
        while (!store_seq_record.head_valid && waited < StallCycles) begin
          tick();
          waited++;
        end
        if (w != 0 && waited > record_wait_max) record_wait_max = waited;
        if (!store_seq_record.head_valid) begin
          if (!allow_stall) report_error($sformatf("record %0d never came", load_interval));
          stalled = 1'b1;
          return;
        end
        check_head(load_interval);
      end
      if (w != 0) begin
        waited = 0;
        while (!store_seq_record.unload_ready && waited < StallCycles) begin
          tick();
          waited++;
        end
        if (waited != 0) window_waits++;
        if (waited > window_wait_max) window_wait_max = waited;
        if (!store_seq_record.unload_ready) begin
          if (!allow_stall) begin
            report_error($sformatf("unload of %0d.%0d never ready", unload_interval, unload_pattern
                         ));
          end
          stalled = 1'b1;
          return;
        end
      end
      ctrl_unload_next <= (w < windows - 1) ?
      '{valid: 1'b1, interval: 4'(load_interval), pattern: 8'(load_pattern)}
      : '0;

      // Shifts, each sampled three cycles after its decision
      for (int unsigned shift = 0; shift < shift_len; shift++) begin
        seq_unload_tag.tag.unload_valid  = w != 0;
        seq_unload_tag.tag.diag          = 1'b0;
        seq_unload_tag.tag.interval      = 4'(unload_interval);
        seq_unload_tag.tag.pattern       = 8'(unload_pattern);
        seq_unload_tag.tag.pattern_first = unload_pattern == 0;
        seq_unload_tag.tag.pattern_last  = unload_pattern == patterns - 1;
        seq_unload_tag.tag.slot_first    = shift == 0;
        seq_unload_tag.tag.slot_last     = shift == shift_len - 1;
        tick();
        tick();
        tick();
        if (w != 0 && shift == 0) check_stage(unload_interval, unload_pattern);
        seq_unload_tag.sample = 1'b1;
        tick();
      end

      // Capture, and the release of the record loaded by this window
      repeat (6) tick();
      if (w < windows - 1 && load_pattern == 0) begin
        ctrl_release <= 1'b1;
        fetch_released++;
      end
      repeat (6) tick();
    end
    ctrl_unload_next <= '0;
  endtask

  task automatic table_start(input int unsigned first, input int unsigned last,
                             input int unsigned patterns);
    consumer_enable            = 1'b0;
    store_len_cfg.pattern_last = 8'(patterns - 1);
    diag_index_m               = -1;
    started_valid_m            = 1'b0;
    expect_tables(first, last, -1);
    clear_counts();
    ctrl_start <= 1'b1;
    ctrl_first <= 4'(first);
    ctrl_last  <= 4'(last);
    expect_header  = 1'b1;
    expect_index   = first;
    expect_word    = 0;
    fetch_started  = 0;
    fetch_released = 0;
    @(posedge clk);
    idle_ctrl();
  endtask

  task automatic table_restart(input int unsigned first, input int unsigned last, input bit diag);
    repeat (2) @(posedge clk);
    diag_index_m    = (diag && image[record_addr(first, 0)][63:48] != 0) ? int'(first) : -1;
    started_valid_m = 1'b0;
    ctrl_restart     <= 1'b1;
    ctrl_diag        <= diag;
    ctrl_first       <= 4'(first);
    ctrl_unload_next <= '0;
    @(posedge clk);
    idle_ctrl();

    // Requests seen up to the restart's own edge were made before it
    @(negedge clk);
    expect_index   = first;
    expect_word    = 0;
    fetch_started  = 0;
    fetch_released = 0;
    expect_tables(first, last, diag ? int'(first) : -1);
  endtask

  task automatic table_end(input string name, input bit diag_run);
    settle(40);
    if (table_expect.size() != 0) begin
      report_error($sformatf("%s: %0d table reads missing", name, table_expect.size()));
    end
    if (diag_run && diag_expect.size() != 0) begin
      report_error($sformatf("%s: %0d diagnostic reads missing", name, diag_expect.size()));
    end
    if (uncorrectable_pulses + bad_header_pulses + index_error_pulses != 0) begin
      report_error($sformatf("%s: unexpected error pulses", name));
    end
    diag_index_m = -1;
    send_stop();
    settle(20);
  endtask

  // A clean run of intervals first to last, with a diagnostic re-run of one
  // interval and then the rest of the run when diag_index is not negative
  task automatic run_tables(input string name, input int unsigned first, input int unsigned last,
                            input int unsigned shift_len, input int diag_index);
    bit stalled;
    table_start(first, last, run_patterns);
    run_windows(first, last, shift_len, '1, 1'b0, stalled);
    if (diag_index >= 0) begin
      table_restart(diag_index, last, 1'b1);
      run_windows(diag_index, last, shift_len, '1, 1'b0, stalled);
    end
    table_end(name, diag_index >= 0);
  endtask

  // A run that meets a broken table or word and stops reading there
  task automatic run_table_error(input string name, input int unsigned last, input int diag_index,
                                 input int unsigned expect_uncorrectable,
                                 input int unsigned expect_bad);
    bit stalled;
    table_start(0, last, run_patterns);
    if (diag_index >= 0) begin
      run_windows(0, last, 2, 1, 1'b1, stalled);
      table_restart(diag_index, last, 1'b1);
    end
    run_windows(diag_index >= 0 ? diag_index : 0, last, 2, '1, 1'b1, stalled);
    settle(100);
    if (!stalled) report_error($sformatf("%s: the run did not stop at the error", name));
    if (uncorrectable_pulses != expect_uncorrectable || bad_header_pulses != expect_bad ||
        index_error_pulses != 0) begin
      report_error($sformatf(
                   "%s: pulses uncorrectable %0d bad %0d index %0d",
                   name,
                   uncorrectable_pulses,
                   bad_header_pulses,
                   index_error_pulses
                   ));
    end
    if (requests_after_error != 0) begin
      report_error($sformatf("%s: %0d reads after the error", name, requests_after_error));
    end
    if (store_guard_state != STORE_ERROR) begin
      report_error($sformatf("%s: state %b, expected error", name, store_guard_state));
    end
    if (store_seq_record.unload_ready) begin
      report_error($sformatf("%s: unload ready after the error", name));
    end
    diag_index_m = -1;
    send_stop();
    settle(20);
  endtask

  // Override phases
  task automatic override_tests();
    bit          stalled;
    int unsigned budget_wait;
    seq_unload_tag = '0;
    ctrl_unload_next <= '0;
    consumer_enable      = 1'b0;
    override_check_count = 0;
    start_check_count    = 0;
    diag_check_count     = 0;
    latency_min          = 1;
    latency_max          = 6;

    // Sorted tables, several entries per pattern and consecutive patterns
    build_image(16);
    build_tables(4, 100, 8, 1'b0);
    run_tables("dense tables", 0, 3, 2, -1);
    build_image(16);
    build_tables(6, 40, 3, 1'b0);
    run_tables("sparse tables", 2, 6, 3, -1);
    build_image(16);
    build_tables(1, 100, 8, 1'b0);
    run_tables("one pattern per interval", 0, 5, 1, -1);
    build_image(16);
    build_tables(5, 0, 8, 1'b0);
    run_tables("last pattern only", 0, 2, 2, -1);

    // Slow OTP: the windows wait and still see every entry in time
    build_image(16);
    build_tables(4, 100, 8, 1'b1);
    latency_min  = 40;
    latency_max  = 120;
    window_waits = 0;
    run_tables("slow OTP", 0, 2, 2, 1);
    if (window_waits == 0) report_error("slow OTP: no window waited");
    latency_min = 1;
    latency_max = 6;

    // Diagnostic re-runs, with and without a diagnostic table
    build_image(16);
    build_tables(5, 60, 4, 1'b1);
    run_tables("diagnostic re-run", 0, 3, 2, 2);
    build_image(16);
    build_tables(3, 60, 4, 1'b0);
    run_tables("re-run without table", 0, 2, 2, 1);

    // A retry in mid-interval reads the table again from its first entry
    for (int unsigned trial = 0; trial < 6; trial++) begin
      int unsigned retry_interval;
      build_image(16);
      build_tables(3, 70, 5, 1'b0);
      table_start(0, 3, 3);
      run_windows(0, 3, 2, $urandom_range(2, 10), 1'b0, stalled);
      retry_interval = $urandom_range(0, 2);
      table_restart(retry_interval, 3, 1'b0);
      run_windows(retry_interval, 3, 2, '1, 1'b0, stalled);
      table_end("retry", 1'b0);
    end

    // Broken tables, each found when its entry is read
    build_image(16);
    build_tables(4, 50, 3, 1'b0);
    clear_table(1);
    put_entry(1, 0, 3, 1'b1);
    put_entry(1, 2, 1, 1'b1);
    put_entry(1, 1, 4, 1'b0);
    run_table_error("unsorted table", 3, -1, 0, 1);
    build_image(16);
    build_tables(4, 50, 3, 1'b0);
    put_entry(2, 4, 0, 1'b0);
    run_table_error("pattern beyond the last", 3, -1, 0, 1);
    build_image(16);
    build_tables(4, 50, 3, 1'b0);
    clear_table(1);
    put_entry(1, 1, 5, 1'b1);
    put_entry(1, 1, 6, 1'b1);
    put_entry(1, 1, 5, 1'b0);
    run_table_error("duplicate group", 3, -1, 0, 1);
    build_image(16);
    build_tables(4, 50, 3, 1'b0);
    clear_table(0);
    put_entry(0, 2, 2, 1'b1);
    put_entry(0, 3, 7, 1'b0);
    image[table_addr(0)+2][40] = 1'b1;
    run_table_error("other bits of word 0", 3, -1, 0, 1);
    build_image(16);
    build_tables(4, 100, 3, 1'b0);
    flip_mask[table_addr(1)+3] = one_bit(9) | one_bit(50);
    run_table_error("uncorrectable table word", 3, -1, 1, 0);
    build_image(16);
    build_tables(4, 50, 3, 1'b1);
    flip_mask[diag_addr(1)+2] = one_bit(1) | one_bit(66);
    run_table_error("uncorrectable diagnostic word", 3, 1, 1, 0);

    // Budget: 8 entries and a diagnostic word on every pattern, L = 200,
    // an OTP that answers each read in 20 cycles
    build_image(16);
    build_tables(4, 100, 8, 1'b1);
    for (int unsigned r = 0; r < NumRecords; r++) begin
      table_size[r] = 0;
      for (int unsigned p = 0; p < 4; p++) begin
        exp_count[r][p]  = 0;
        exp_groups[r][p] = '0;
        for (int unsigned g = 0; g < 8; g++) put_entry(r, p, (g + p) % 8, 1'b1);
      end
    end
    latency_min     = 20;
    latency_max     = 20;
    window_wait_max = 0;
    record_wait_max = 0;
    run_tables("budget", 0, 3, 200, 0);
    budget_wait = window_wait_max;
    $display(
        "metric override_window_wait_cycles %0d (8 entries and a diagnostic word per pattern, L = 200, OTP latency 20)",
        budget_wait);
    $display("metric override_record_wait_cycles %0d", record_wait_max);
    if (budget_wait != 0 || record_wait_max != 0) begin
      report_error("budget: a window waited with an OTP of 20 cycles");
    end
    latency_min = 1;
    latency_max = 6;

    $display("%0d pattern starts checked, %0d with overrides, %0d diagnostic words",
             start_check_count, override_check_count, diag_check_count);
    if (override_check_count < 100 || diag_check_count < 10) begin
      report_error("too few override or diagnostic checks");
    end
  endtask

  // Test sequence
  initial begin
    int unsigned expected_count;
    int unsigned waited;
    int unsigned late_restarts;
    int unsigned first;
    int unsigned last;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_store seed %0d", seed);
    idle_ctrl();
    ctrl_release               = 1'b0;
    decomp_store_pop           = '0;
    ctrl_unload_next           = '0;
    seq_unload_tag             = '0;
    store_len_cfg              = '0;
    store_len_cfg.mode         = MODE_BIST;
    store_len_cfg.pattern_last = 8'd255;
    otp_rvalid                 = 1'b0;
    consumer_enable            = 1'b0;
    clear_counts();
    build_image(16);
    apply_reset(5);

    // Start in the first cycle after reset
    run_clean("first cycle start", 0, 3, 0);

    // Release and prefetch order over 16 records, slow and fast consumers
    consumer_delay_max = 40;
    run_clean("slow release", 0, 15, 0);
    consumer_delay_max = 400;
    run_clean("stalled release", 0, 15, 0);
    consumer_delay_max = 0;
    run_clean("fast release", 0, 15, 0);
    consumer_delay_max = 8;
    run_clean("records 5 to 9", 5, 9, 0);
    run_clean("single record", 15, 15, 0);

    // Stray answers with nothing outstanding
    stray_enable = 1'b1;
    run_clean("stray answers", 0, 15, 0);
    stray_enable                  = 1'b0;

    // Single-bit errors in a seed, a signature and a control word
    flip_mask[record_addr(2, 1)]  = one_bit(17);
    flip_mask[record_addr(3, 2)]  = one_bit(63);
    flip_mask[record_addr(4, 0)]  = one_bit(2);
    flip_mask[0]                  = one_bit(70);
    flip_mask[record_addr(5, 11)] = one_bit(7);
    run_clean("single errors", 0, 7, 5);
    if (store_guard_status.corrected_count != 5) begin
      report_error($sformatf("corrected_count %0d, expected 5", store_guard_status.corrected_count
                   ));
    end
    expected_count = 5;

    // Every single-bit position in a seed word
    build_image(16);
    for (int unsigned position = 0; position < CodeBits; position++) begin
      flip_mask[record_addr(0, 1)] = one_bit(position);
      run_clean($sformatf("bit %0d", position), 0, 0, 1);
      expected_count++;
    end

    // Every single-bit position in a test-point word
    build_image(16);
    for (int unsigned position = 0; position < CodeBits; position++) begin
      flip_mask[record_addr(0, 11)] = one_bit(position);
      run_clean($sformatf("test-point bit %0d", position), 0, 0, 1);
      expected_count++;
    end
    if (store_guard_status.corrected_count != 16'(expected_count)) begin
      report_error(
          $sformatf(
          "corrected_count %0d, expected %0d", store_guard_status.corrected_count, expected_count));
    end

    // Double-bit errors and read failures
    build_image(16);
    flip_mask[record_addr(3, 1)] = one_bit(5) | one_bit(40);
    run_error("double in seed", 0, 7, 3, 1, 0, 0);
    build_image(16);
    flip_mask[record_addr(2, 2)] = one_bit(64) | one_bit(71);
    run_error("double in signature", 0, 7, 2, 1, 0, 0);
    build_image(16);
    flip_mask[record_addr(1, 0)] = one_bit(0) | one_bit(1);
    run_error("double in control", 0, 7, 1, 1, 0, 0);
    build_image(16);
    flip_mask[record_addr(3, 11)] = one_bit(2) | one_bit(12);
    run_error("double in test-point word", 0, 7, 3, 1, 0, 0);
    build_image(16);
    flip_mask[record_addr(6, 11)] = one_bit(30) | one_bit(67);
    run_error("double in test-point word and check", 0, 7, 6, 1, 0, 0);
    build_image(16);
    flip_mask[record_addr(4, 7)] = one_bit(0) | one_bit(4) | one_bit(70);
    run_error("syndrome above 71", 0, 7, 4, 1, 0, 0);
    build_image(16);
    rerror_at[record_addr(5, 9)] = 1'b1;
    run_error("read error", 0, 7, 5, 1, 0, 0);
    build_image(16);
    flip_mask[0] = one_bit(33) | one_bit(34);
    run_error("double in header", 0, 7, -1, 1, 0, 0);

    // Bad header, each field
    build_image(16);
    image[0] = header_word(32'h5556_4C43, 8'h01, 5'd16);
    run_error("bad magic", 0, 3, -1, 0, 1, 0);
    image[0] = header_word(32'h5556_4C42, 8'h03, 5'd16);
    run_error("bad version", 0, 3, -1, 0, 1, 0);
    image[0] = header_word(32'h5556_4C42, 8'h00, 5'd16);
    run_error("version 0", 0, 3, -1, 0, 1, 0);
    image[0] = header_word(32'h5556_4C42, 8'h01, 5'd8);
    run_error("count below", 0, 8, -1, 0, 1, 0);
    image[0] = header_word(32'h5556_4C42, 8'h01, 5'd0);
    run_error("count zero", 0, 0, -1, 0, 1, 0);
    image[0] = header_word(32'h5556_4C42, 8'h01, 5'd9);
    run_clean("count exact", 0, 8, 0);

    // Record checks
    build_image(16);
    image[record_addr(6, 0)][3:0] = 4'd9;
    run_error("index mismatch", 4, 10, 6, 0, 0, 1);
    build_image(16);
    stuck_zero_mask = 16'h0080;
    run_error("stuck index bit", 8, 12, 8, 0, 0, 1);
    build_image(16);
    image[record_addr(3, 0)][15:13] = 3'd7;
    run_error("stagger 7", 0, 5, 3, 0, 1, 0);

    // Restart in mid-fetch with the late answer ignored
    build_image(16);
    late_restarts = 0;
    for (int unsigned trial = 0; trial < 20; trial++) begin
      first = $urandom_range(0, 12);
      last  = $urandom_range(first + 1, 15);
      send_start(first, last);
      wait_presented("restart lead-in", 1);
      settle($urandom_range(0, 30));
      next_latency = 60;
      waited       = 0;
      while (!otp_req && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      if (otp_req) begin
        late_restarts++;
      end
      @(posedge clk);
      settle($urandom_range(0, 20));
      first = $urandom_range(0, last);
      send_restart(first);
      wait_presented("after restart", last - first + 1);
      settle(80);
      if (uncorrectable_pulses + bad_header_pulses + index_error_pulses != 0) begin
        report_error("restart: error pulses");
      end
      send_stop();
      settle(80);
    end

    if (late_restarts < 10) begin
      report_error($sformatf("only %0d restarts met a late answer", late_restarts));
    end

    // Stop in mid-fetch, then a new run
    for (int unsigned trial = 0; trial < 10; trial++) begin
      send_start(0, 15);
      settle($urandom_range(1, 120));
      send_stop();
      settle($urandom_range(1, 10));
      if (store_seq_record.head_valid) begin
        report_error("head valid after stop");
      end
      run_clean("after stop", 2, 9, 0);
    end

    // Reset in mid-read, then a start in the first cycle after reset
    for (int unsigned trial = 0; trial < 10; trial++) begin
      send_start(0, 15);
      next_latency = 30;
      settle($urandom_range(5, 200));
      apply_reset($urandom_range(1, 4));
      if (store_guard_status.corrected_count != 0 || store_guard_status.header_ok) begin
        report_error("status not cleared by reset");
      end
      run_clean("after reset", 0, 15, 0);
    end

    // Saturation of the corrected count
    apply_reset(2);
    build_image(16);
    for (int unsigned r = 0; r < NumRecords; r++) begin
      for (int unsigned w = 0; w < RecordWords; w++) begin
        flip_mask[record_addr(r, w)] = one_bit($urandom_range(0, CodeBits - 1));
      end
    end
    flip_mask[0]       = one_bit(3);
    latency_max        = 1;
    consumer_delay_max = 0;
    expected_count     = 0;
    while (expected_count < 65600) begin
      run_clean("saturation", 0, 15, NumRecords * RecordWords + 1);
      expected_count += NumRecords * RecordWords + 1;
    end
    if (store_guard_status.corrected_count != 16'hFFFF) begin
      report_error($sformatf(
                   "corrected_count %0d, expected saturation", store_guard_status.corrected_count));
    end

    // Override tables and diagnostic words
    apply_reset(2);
    override_tests();

    // A start in manufacturing mode reads nothing
    store_len_cfg.mode = MODE_MFG;
    read_count         = 0;
    send_start(0, 3);
    consumer_enable = 1'b0;
    settle(100);
    if (read_count != 0 || store_guard_state != STORE_IDLE) begin
      report_error("manufacturing start read from OTP");
    end
    store_len_cfg.mode = MODE_BIST;

    settle(10);
    $display("%0d OTP reads", read_count);
    if (error_count != 0) begin
      $display("FAIL: %0d errors", error_count);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
