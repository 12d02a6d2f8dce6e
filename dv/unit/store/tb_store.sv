// uvl_store unit testbench
//
// A behavioural OTP answers with random latency and encodes every word with
// its own SECDED encoder, and can corrupt words, fail reads, answer when
// nothing is outstanding and fault an address bit. A sequencer model starts
// runs and releases stages after random delays. Every presented record is
// compared field by field with the image, every request address with the
// expected fetch order, and otp_wait with the outstanding read seen at the port.
module tb_store;
  timeunit 1ps; timeprecision 1ps;
  import uvl_pkg::*;

  localparam int unsigned ClkHalfPeriod = 1562;
  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned CodeBits = 72;
  localparam int unsigned RecordWords = 11;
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
  seq_store_t                     seq_store_ctrl;
  logic                           ctrl_start;
  logic                           ctrl_stop;
  logic                           ctrl_restart;
  logic         [ INTERVAL_W-1:0] ctrl_first;
  logic         [ INTERVAL_W-1:0] ctrl_last;
  logic                           ctrl_release;
  logic                           otp_req;
  logic         [ OTP_ADDR_W-1:0] otp_addr;
  logic                           otp_rvalid;
  logic         [ OTP_DATA_W-1:0] otp_rdata;
  logic         [OTP_CHECK_W-1:0] otp_rcheck;
  logic                           otp_rerror;
  store_seq_t                     store_seq_record;
  store_guard_t                   store_guard_status;
  store_state_e                   store_guard_state;

  uvl_store u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_store_ctrl    (seq_store_ctrl),
      .otp_req           (otp_req),
      .otp_addr          (otp_addr),
      .otp_rvalid        (otp_rvalid),
      .otp_rdata         (otp_rdata),
      .otp_rcheck        (otp_rcheck),
      .otp_rerror        (otp_rerror),
      .store_seq_record  (store_seq_record),
      .store_guard_status(store_guard_status),
      .store_guard_state (store_guard_state)
  );

  bind uvl_store uvl_store_check u_store_check (.*);

  assign seq_store_ctrl = '{
          start: ctrl_start,
          restart: ctrl_restart,
          stop: ctrl_stop,
          first_index: ctrl_first,
          last_index: ctrl_last,
          release_stage: ctrl_release
      };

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
      image[record_addr(r, 0)] = control;
      for (int unsigned w = 1; w < RecordWords; w++) begin
        image[record_addr(r, w)] = {$urandom(), $urandom()};
      end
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
          model_wait = $urandom_range(1, latency_max);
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

  always @(posedge clk) begin
    if (rst_n && otp_req) begin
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
    logic    [OTP_DATA_W-1:0] control;
    record_t                  head;
    logic    [NUM_CHAINS-1:0] mask;
    control = image[record_addr(index, 0)];
    head    = store_seq_record.head;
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
    if (head.seed != image[record_addr(index, 1)]) begin
      report_error($sformatf("record %0d seed differs", index));
    end
    if (head.signature != image[record_addr(index, 2)]) begin
      report_error($sformatf("record %0d signature differs", index));
    end
    if (head.mask != mask) begin
      report_error($sformatf("record %0d mask differs", index));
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
    ctrl_start   <= 1'b0;
    ctrl_stop    <= 1'b0;
    ctrl_restart <= 1'b0;
    ctrl_first   <= 4'($urandom());
    ctrl_last    <= 4'($urandom());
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
    expect_index   = first;
    expect_word    = 0;
    fetch_started  = 0;
    fetch_released = 0;
    consumer_next  = first;
    @(posedge clk);
    idle_ctrl();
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
    ctrl_release    = 1'b0;
    otp_rvalid      = 1'b0;
    consumer_enable = 1'b0;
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
    stray_enable                 = 1'b0;

    // Single-bit errors in a seed, a signature and a control word
    flip_mask[record_addr(2, 1)] = one_bit(17);
    flip_mask[record_addr(3, 2)] = one_bit(63);
    flip_mask[record_addr(4, 0)] = one_bit(2);
    flip_mask[0]                 = one_bit(70);
    run_clean("single errors", 0, 7, 4);
    if (store_guard_status.corrected_count != 4) begin
      report_error($sformatf("corrected_count %0d, expected 4", store_guard_status.corrected_count
                   ));
    end
    expected_count = 4;

    // Every single-bit position in a seed word
    build_image(16);
    for (int unsigned position = 0; position < CodeBits; position++) begin
      flip_mask[record_addr(0, 1)] = one_bit(position);
      run_clean($sformatf("bit %0d", position), 0, 0, 1);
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
    image[0] = header_word(32'h5556_4C42, 8'h02, 5'd16);
    run_error("bad version", 0, 3, -1, 0, 1, 0);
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
      run_clean("saturation", 0, 15, 177);
      expected_count += 177;
    end
    if (store_guard_status.corrected_count != 16'hFFFF) begin
      report_error($sformatf(
                   "corrected_count %0d, expected saturation", store_guard_status.corrected_count));
    end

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
