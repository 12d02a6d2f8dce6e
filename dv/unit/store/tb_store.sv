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
//
// The top-up phases use version 0x02 images, whose records carry word 12 and
// a stream at an address of their own, and a decompressor model that pops
// the stream buffer with a chosen delay. The stream model plans the run from
// the image: the next stream word to be read and the next to be popped. Every
// stream read is checked for its address, and for reading no more than four
// words ahead of the pops. Every pop is checked for the word, its parity and
// last flag and the stream status that follows. At every flush the stream
// words of the image are drawn again, so that a word read before the flush
// cannot pass for one read after it.
//
// TestCase keeps one case of the sequence, or every case when empty.
module tb_store #(
    parameter string TestCase = ""
);
  timeunit 1ps; timeprecision 1ps;
  import uvl_pkg::*;

  localparam int unsigned ClkHalfPeriod = 1562;
  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned CodeBits = 72;
  localparam int unsigned RecordWords = 12;
  localparam int unsigned RecordWordsTopup = 13;
  localparam int unsigned NumRecords = 16;
  localparam int unsigned CaseTimeout = 20_000;
  localparam int unsigned StreamTimeout = 400_000;

  // Clock, reset, seed
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle_count = 0;
  longint unsigned case_start_cycle = 0;
  int unsigned     seed = 1;
  int unsigned     error_count = 0;

  always #(ClkHalfPeriod) clk = ~clk;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count - case_start_cycle > WatchdogCycles) begin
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
  logic        [OTP_DATA_W-1:0] image                      [int unsigned];
  logic        [  CodeBits-1:0] flip_mask                  [int unsigned];
  bit                           rerror_at                  [int unsigned];
  logic        [OTP_ADDR_W-1:0] stuck_zero_mask = '0;
  int unsigned                  latency_min = 1;
  int unsigned                  latency_max = 6;
  int unsigned                  next_latency = 0;
  bit                           stray_enable = 1'b0;
  int unsigned                  record_words = RecordWords;

  // Top-up plan of every record, D of 0 for a pseudo-random one
  localparam int unsigned StreamBase = 'h8000;
  localparam int unsigned StreamStride = 'h0800;
  localparam int unsigned BufferWords = 4;

  int unsigned topup_d   [NumRecords];
  int unsigned topup_c   [NumRecords];
  int unsigned topup_addr[NumRecords];
  int unsigned topup_len [NumRecords];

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
    record_words    = RecordWords;
    for (int unsigned r = 0; r < NumRecords; r++) begin
      topup_d[r]               = 0;
      topup_c[r]               = 0;
      topup_addr[r]            = 0;
      topup_len[r]             = 0;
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
  logic        [OTP_DATA_W-1:0] model_data;
  bit                           port_pending;
  int unsigned                  read_count;

  function automatic logic [OTP_DATA_W-1:0] image_word(input logic [OTP_ADDR_W-1:0] addr);
    return image.exists(addr) ? image[addr] : {$urandom(), $urandom()};
  endfunction

  // The data is taken when the read is requested, so a stream word drawn
  // again at a flush does not change a read already in flight
  task automatic drive_response(input logic [OTP_ADDR_W-1:0] addr,
                                input logic [OTP_DATA_W-1:0] data);
    logic [CodeBits-1:0] code;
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
        model_data    = image_word(model_addr);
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
          drive_response(model_addr, model_data);
          model_pending = 1'b0;
        end
      end else if (stray_enable && !otp_req && ($urandom_range(0, 7) == 0)) begin
        logic [OTP_ADDR_W-1:0] stray_addr;
        stray_addr = 16'($urandom_range(0, 16'h00FF));
        drive_response(stray_addr, image_word(stray_addr));
      end
    end
  end

  // Stream model
  // read_interval and read_word name the next stream word that the store
  // should read, pop_interval and pop_word the next word that should leave
  // the buffer, -1 for none. reads_ahead counts the words read since the last
  // flush, less the pops. A flush of its own rewinds the stream being read
  // when that stream has words left to read, and drops everything read so far.
  localparam int unsigned PopNever = 0;
  localparam int unsigned PopAtOnce = 1;
  localparam int unsigned PopRandom = 2;
  localparam int unsigned PopCount = 3;
  localparam int unsigned PriorityMargin = 12;

  int unsigned     run_last;
  bit              topup_run;
  bit              restream_on_flush;
  bit              priority_check;
  int              read_interval = -1;
  int unsigned     read_word;
  int              pop_interval = -1;
  int unsigned     pop_word;
  int unsigned     reads_ahead;
  int unsigned     stream_reads;
  int unsigned     stream_pops;
  bit              word12_seen         [NumRecords];
  longint unsigned word12_cycle        [NumRecords];
  longint unsigned stream_ready_cycle;
  int unsigned     pop_mode = PopNever;
  int unsigned     pop_delay_max = 6;
  int unsigned     pop_delay;
  int unsigned     pop_budget;
  bit              pop_want;
  bit              status_due;
  stream_status_t  status_expected;

  assign decomp_store_pop.pop = pop_want && store_decomp_stream.valid;

  function automatic int next_topup(input int interval);
    for (int r = interval; r <= int'(run_last); r++) begin
      if (topup_d[r] != 0) return r;
    end
    return -1;
  endfunction

  // Stream words of record r, with the bits past the stream's end at 0
  task automatic fill_stream(input int unsigned r);
    int unsigned bits;
    bits = topup_d[r] * store_len_cfg.shift_len * topup_c[r];
    for (int unsigned k = 0; k < topup_len[r]; k++) begin
      logic [OTP_DATA_W-1:0] word;
      word = {$urandom(), $urandom()};
      if (bits > 64 * k && bits - 64 * k < 64) begin
        word = word & ((64'd1 << (bits - 64 * k)) - 1);
      end
      image[topup_addr[r]+k] = word;
    end
  endtask

  task automatic restream();
    for (int unsigned r = 0; r < NumRecords; r++) begin
      if (topup_d[r] != 0) fill_stream(r);
    end
  endtask

  task automatic stream_read_seen(input logic [OTP_ADDR_W-1:0] addr);
    stream_reads++;
    if (read_interval < 0) begin
      report_error($sformatf("stream read 0x%04x with no stream word due", addr));
      return;
    end
    if (addr != 16'(topup_addr[read_interval] + read_word)) begin
      report_error(
          $sformatf(
          "stream read 0x%04x, expected stream %0d word %0d", addr, read_interval, read_word));
    end
    if (read_word == 0 && !word12_seen[read_interval]) begin
      report_error($sformatf("stream %0d read before word 12 of its record", read_interval));
    end
    reads_ahead++;
    if (reads_ahead > BufferWords) begin
      report_error($sformatf("stream read %0d words ahead of the pops", reads_ahead));
    end
    read_word++;
    if (read_word == topup_len[read_interval]) begin
      read_interval = next_topup(read_interval + 1);
      read_word     = 0;
    end
    stream_ready_cycle = cycle_count;
  endtask

  // A stream read must go ahead of any other read once the stream has a word
  // to read and its record word 12 has been read, with room in the buffer
  task automatic other_read_seen(input logic [OTP_ADDR_W-1:0] addr);
    longint unsigned since;
    if (!priority_check || read_interval < 0 || reads_ahead + 2 > BufferWords) return;
    if (read_word == 0 && !word12_seen[read_interval]) return;
    since = stream_ready_cycle;
    if (read_word == 0 && word12_cycle[read_interval] > since) since = word12_cycle[read_interval];
    if (cycle_count > since + latency_max + PriorityMargin) begin
      report_error($sformatf(
                   "read 0x%04x while stream %0d word %0d waited", addr, read_interval, read_word));
    end
  endtask

  task automatic stream_pop_seen();
    logic [OTP_DATA_W-1:0] word;
    bit                    last;
    stream_pops++;
    if (pop_interval < 0) begin
      report_error("pop with no stream word due");
      return;
    end
    word = image[topup_addr[pop_interval]+pop_word];
    last = pop_word + 1 == topup_len[pop_interval];
    if (store_decomp_stream.data != word || store_decomp_stream.parity != ^word ||
        store_decomp_stream.last != last) begin
      report_error($sformatf("pop of stream %0d word %0d differs", pop_interval, pop_word));
    end
    if (reads_ahead == 0) begin
      report_error("pop of a word that was not read");
    end else begin
      reads_ahead--;
    end
    status_expected = '{active: !last, interval: 4'(pop_interval), words: 16'(pop_word + 1)};
    status_due      = 1'b1;
    pop_word++;
    if (last) begin
      pop_interval = next_topup(pop_interval + 1);
      pop_word     = 0;
    end
  endtask

  task automatic stream_plan(input int unsigned first);
    for (int unsigned r = 0; r < NumRecords; r++) word12_seen[r] = 1'b0;
    read_interval = next_topup(int'(first));
    read_word     = 0;
    pop_interval  = read_interval;
    pop_word      = 0;
  endtask

  // Stream reads and pops are taken before a flush sampled at the same edge,
  // because the store made them before it saw the flush
  always @(posedge clk) begin
    bit clear_now;
    if (!rst_n) begin
      read_interval = -1;
      pop_interval  = -1;
      reads_ahead   = 0;
      status_due    = 1'b0;
    end else begin
      if (status_due && store_access_stream != status_expected) begin
        report_error($sformatf("stream status %h, expected %h", store_access_stream, status_expected
                     ));
      end
      status_due = 1'b0;

      if (otp_req && otp_addr >= StreamBase) begin
        stream_read_seen(otp_addr);
      end else if (otp_req) begin
        other_read_seen(otp_addr);
      end

      clear_now = ctrl_stream_flush || ctrl_start || ctrl_restart || ctrl_stop;
      if (decomp_store_pop.pop && !clear_now) begin
        stream_pop_seen();
      end
      if (decomp_store_pop.pop && pop_budget != 0) begin
        pop_budget--;
      end

      if (clear_now) begin
        reads_ahead = 0;
        if (ctrl_start) begin
          run_last = ctrl_last;
          if (store_len_cfg.mode == MODE_BIST) begin
            stream_plan(ctrl_first);
          end else begin
            read_interval = -1;
            pop_interval  = -1;
          end
        end else if (ctrl_restart) begin
          stream_plan(ctrl_first);
        end else if (ctrl_stop) begin
          read_interval = -1;
          pop_interval  = -1;
        end else begin
          read_word    = 0;
          pop_interval = read_interval;
          pop_word     = 0;
        end
        if (restream_on_flush) restream();
      end
    end

    case (pop_mode)
      PopNever:  pop_want <= 1'b0;
      PopAtOnce: pop_want <= 1'b1;
      PopCount:  pop_want <= pop_budget != 0;
      default: begin
        if (decomp_store_pop.pop) pop_delay = $urandom_range(0, pop_delay_max);
        if (pop_delay != 0) begin
          pop_delay--;
          pop_want <= 1'b0;
        end else begin
          pop_want <= 1'b1;
        end
      end
    endcase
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
    if (rst_n && otp_req && !expect_header && otp_addr >= StreamBase) begin
      // The stream model follows stream reads
    end else if (rst_n && otp_req && !expect_header && otp_addr >= TableBase) begin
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
        if (expect_word == REC_WORD_TOPUP && expect_index < NumRecords) begin
          word12_seen[expect_index]  = 1'b1;
          word12_cycle[expect_index] = cycle_count;
        end
        if (expect_word == record_words - 1) begin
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
    logic         [OTP_DATA_W-1:0] topup;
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
    if (record_words == RecordWordsTopup) begin
      topup = image[record_addr(index, REC_WORD_TOPUP)];
    end else begin
      topup = '0;
    end
    if (head.topup.det_patterns != topup[8:0] || head.topup.channels != topup[19:16] ||
        head.topup.stream_addr != topup[47:32] || head.topup.stream_len != topup[63:48]) begin
      report_error($sformatf("record %0d top-up word differs", index));
    end
    if (store_seq_record.head.capture != head.capture ||
        store_seq_record.head.low_toggle != head.low_toggle ||
        store_seq_record.head.tp_word != head.tp_word ||
        store_seq_record.head.det_patterns != topup[8:0] ||
        store_seq_record.head.channels != topup[19:16]) begin
      report_error($sformatf("record %0d fields toward the sequencer differ", index));
    end
  endtask

  // In a top-up run the sequencer frees record r only after it has loaded
  // the first window of interval r, so every earlier stream has been taken
  // and so has the first word of r's own stream
  function automatic bit release_allowed(input int unsigned index);
    if (!topup_run || pop_interval < 0 || pop_interval > int'(index)) return 1'b1;
    return (pop_interval == int'(index)) && (pop_word != 0);
  endfunction

  always @(posedge clk) begin
    ctrl_release <= 1'b0;
    if (!rst_n) begin
      consumer_released = 1'b0;
    end else if (consumer_released) begin
      consumer_released = 1'b0;
    end else if (consumer_enable && store_seq_record.head_valid && release_allowed(
            consumer_next
        )) begin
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
    ctrl_start        <= 1'b1;
    ctrl_stream_flush <= 1'b1;
    ctrl_first        <= 4'(first);
    ctrl_last         <= 4'(last);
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
    ctrl_restart      <= 1'b1;
    ctrl_stream_flush <= 1'b1;
    ctrl_first        <= 4'(first);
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
    ctrl_stop         <= 1'b1;
    ctrl_stream_flush <= 1'b1;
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
    int unsigned waited;
    send_start(first, last);
    good_records = (bad < 0) ? 0 : bad - first;
    wait_presented(name, good_records);

    // Stream words go ahead of record words, so a bad record can be read
    // long after the records before it
    waited = 0;
    while (!error_seen && waited < StreamTimeout) begin
      @(posedge clk);
      waited++;
    end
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
  int unsigned window_wait_at  [int unsigned];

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
        window_wait_at[w] = waited;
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
    ctrl_start        <= 1'b1;
    ctrl_stream_flush <= 1'b1;
    ctrl_first        <= 4'(first);
    ctrl_last         <= 4'(last);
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
    ctrl_restart      <= 1'b1;
    ctrl_stream_flush <= 1'b1;
    ctrl_diag         <= diag;
    ctrl_first        <= 4'(first);
    ctrl_unload_next  <= '0;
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

  // Read order at the slowest OTP rate
  // The stage holds one pattern's entries and the hold the next pattern's
  // first entry, so once u patterns of interval 0 have started to unload the
  // reader can have read every word of patterns 0 to u and the first entry of
  // pattern u+1. No word of record 1 may be read before those. We count the
  // starts and the staging of record 0 only from two cycles before the read,
  // the time the reader takes to ask. In a diagnostic re-run the word of
  // pattern u+1 is asked for when pattern u starts, so the diagnostic words
  // of patterns 0 to u must have been read too.
  localparam int unsigned RateLatency = 46;
  localparam int unsigned RatePatterns = 8;
  localparam int unsigned RateEntries = 8;

  bit              order_check;
  bit              order_strict;
  bit              order_diag;
  int unsigned     order_errors;
  longint unsigned unload_start_cycle[$];
  longint unsigned head_cycle;
  bit              head_seen;

  function automatic bit record_read(input logic [OTP_ADDR_W-1:0] addr, input int unsigned index);
    return addr >= 16'(record_addr(index, 0)) && addr < 16'(record_addr(index, RecordWords));
  endfunction

  always @(posedge clk) begin
    if (!order_check) begin
      unload_start_cycle.delete();
      head_seen = 1'b0;
    end else begin
      if (!head_seen && store_seq_record.head_valid) begin
        head_seen  = 1'b1;
        head_cycle = cycle_count;
      end
      if (otp_req && record_read(
              otp_addr, 1
          ) && (order_strict || (head_seen && cycle_count >= head_cycle + 2))) begin
        int unsigned started;
        int unsigned needed;
        int unsigned read;
        int unsigned word;
        started = 0;
        foreach (unload_start_cycle[k]) begin
          if (unload_start_cycle[k] + 2 <= cycle_count) started++;
        end
        needed = 2 * RateEntries * (started + 1) + 2;
        if (needed > 2 * table_size[0]) needed = 2 * table_size[0];
        read = 2 * table_size[0];
        foreach (table_expect[k]) begin
          if (table_expect[k] < table_addr(1)) read--;
        end
        word = int'(otp_addr) - record_addr(1, 0);
        if (order_diag && RatePatterns - diag_expect.size() < started + 1 &&
            diag_expect.size() != 0) begin
          order_errors++;
          report_error($sformatf(
                       "record 1 word %0d read with %0d diagnostic words read after %0d starts",
                       word,
                       RatePatterns - diag_expect.size(),
                       started
                       ));
        end
        if (read < needed) begin
          order_errors++;
          report_error($sformatf(
                       "record 1 word %0d read with %0d of %0d table words of interval 0 read",
                       word,
                       read,
                       needed
                       ));
        end
      end
      if (seq_unload_tag.sample && seq_unload_tag.tag.unload_valid &&
          seq_unload_tag.tag.slot_first && seq_unload_tag.tag.interval == 4'd0) begin
        unload_start_cycle.push_back(cycle_count);
      end
    end
  end

  // Only the first two windows of an interval may wait at this rate
  function automatic int unsigned rate_late_wait(input string name);
    int unsigned late_wait;
    late_wait = 0;
    foreach (window_wait_at[w]) begin
      $display("metric %s_window_wait %0d %0d", name, w, window_wait_at[w]);
      if (w % RatePatterns >= 2 && window_wait_at[w] > late_wait) late_wait = window_wait_at[w];
    end
    $display(
        "metric %s_late_window_wait_cycles %0d (8 entries per pattern, L = 200, OTP latency %0d)",
        name, late_wait, RateLatency);
    return late_wait;
  endfunction

  // With strict set, record 1 is held to the table order from the start of
  // the run, also before record 0 is staged
  task automatic table_rate_case(input string name, input bit strict);
    bit          stalled;
    int unsigned late_wait;
    seq_unload_tag = '0;
    ctrl_unload_next <= '0;
    build_image(16);
    build_tables(RatePatterns, 100, RateEntries, 1'b1);
    for (int unsigned r = 0; r < NumRecords; r++) begin
      table_size[r] = 0;
      for (int unsigned p = 0; p < RatePatterns; p++) begin
        exp_count[r][p]  = 0;
        exp_groups[r][p] = '0;
        for (int unsigned g = 0; g < RateEntries; g++) put_entry(r, p, (g + 3 * p) % 8, 1'b1);
      end
    end
    latency_min     = RateLatency;
    latency_max     = RateLatency;
    window_wait_max = 0;
    record_wait_max = 0;
    window_wait_at.delete();
    order_errors = 0;
    order_diag   = 1'b0;
    order_strict = strict;
    order_check  = 1'b1;
    table_start(0, 1, RatePatterns);
    run_windows(0, 1, 200, '1, 1'b0, stalled);
    order_check = 1'b0;
    late_wait   = rate_late_wait(name);
    if (late_wait != 0) begin
      report_error($sformatf(
                   "%s: a window past the second of its interval waited %0d cycles", name, late_wait
                   ));
    end

    // Diagnostic re-run of interval 0 with a diagnostic word per pattern. The
    // specification lets the windows of a re-run wait at this rate, so their
    // waits are only measured.
    window_wait_at.delete();
    table_restart(0, 1, 1'b1);
    order_diag  = 1'b1;
    order_check = 1'b1;
    run_windows(0, 1, 200, '1, 1'b0, stalled);
    order_check  = 1'b0;
    order_diag   = 1'b0;
    order_strict = 1'b0;
    void'(rate_late_wait({name, "_rerun"}));
    table_end(name, 1'b1);
    $display("metric %s_order_errors %0d", name, order_errors);
    latency_min = 1;
    latency_max = 6;
  endtask

  // An error entered just before the next pattern is named
  // The sequencer may name the next pattern in any cycle, also the one after
  // the store has stopped at an error, and must then see no ready.
  task automatic error_ready_case();
    for (int unsigned variant = 0; variant < 3; variant++) begin
      int unsigned waited;
      build_image(16);
      case (variant)
        0:       image[record_addr(1, 0)][15:13] = 3'd7;
        1:       image[record_addr(1, 0)][3:0] = 4'd9;
        default: flip_mask[record_addr(1, 0)] = one_bit(4) | one_bit(40);
      endcase
      latency_min = 1;
      latency_max = 1;
      ctrl_unload_next <= '0;
      send_start(0, 2);
      consumer_enable = 1'b0;

      waited          = 0;
      @(negedge clk);
      while (store_guard_state != STORE_ERROR && waited < CaseTimeout) begin
        @(negedge clk);
        waited++;
      end
      if (store_guard_state != STORE_ERROR) begin
        report_error($sformatf("error ready %0d: no error", variant));
      end

      // The name rises in the second cycle in the error state, and the
      // sequencer samples it with the ready of that same cycle
      @(negedge clk);
      ctrl_unload_next <= '{valid: 1'b1, interval: 4'd0, pattern: 8'd0};
      repeat (4) begin
        if (store_seq_record.unload_ready) begin
          report_error($sformatf("error ready %0d: unload ready in the error state", variant));
        end
        @(negedge clk);
      end
      ctrl_unload_next <= '0;
      send_stop();
      settle(20);
      if (!store_seq_record.unload_ready) begin
        report_error($sformatf("error ready %0d: no unload ready after the stop", variant));
      end
    end
    latency_max = 6;
  endtask

  // Top-up images
  function automatic int unsigned stream_words(input int unsigned d, input int unsigned c);
    return (d * store_len_cfg.shift_len * c + 63) / 64;
  endfunction

  function automatic int unsigned pick_channels();
    int unsigned choice;
    choice = $urandom_range(0, 3);
    return 1 << choice;
  endfunction

  // Word 12 of record r as given, with the stream filled when D is not 0
  task automatic put_topup(input int unsigned r, input int unsigned d, input int unsigned c,
                           input int unsigned addr, input int unsigned len);
    logic [OTP_DATA_W-1:0] word;
    topup_d[r]                            = d;
    topup_c[r]                            = c;
    topup_addr[r]                         = addr;
    topup_len[r]                          = len;
    word                                  = '0;
    word[8:0]                             = 9'(d);
    word[19:16]                           = 4'(c);
    word[47:32]                           = 16'(addr);
    word[63:48]                           = 16'(len);
    image[record_addr(r, REC_WORD_TOPUP)] = word;
    if (d != 0) begin
      image[record_addr(r, 0)][18:16] = '0;
      fill_stream(r);
    end
  endtask

  // A stream of the exact length at the record's own place
  task automatic put_stream(input int unsigned r, input int unsigned d, input int unsigned c);
    put_topup(r, d, c, StreamBase + StreamStride * r, stream_words(d, c));
  endtask

  task automatic put_random(input int unsigned r);
    put_topup(r, 0, 0, 0, 0);
  endtask

  // Version 0x02 image whose records have a stream with percent chance
  task automatic build_topup_image(input int unsigned count, input int unsigned patterns,
                                   input int unsigned shift_len, input int unsigned percent);
    build_image(count);
    image[0]                   = header_word(32'h5556_4C42, 8'h02, 5'(count));
    record_words               = RecordWordsTopup;
    store_len_cfg.pattern_last = 8'(patterns - 1);
    store_len_cfg.shift_len    = 8'(shift_len);
    for (int unsigned r = 0; r < NumRecords; r++) begin
      if ($urandom_range(0, 99) < percent) begin
        put_stream(r, $urandom_range(1, patterns), pick_channels());
      end else begin
        put_random(r);
      end
    end
  endtask

  task automatic wait_streams(input string name);
    int unsigned waited;
    waited = 0;
    while (pop_interval >= 0 && waited < StreamTimeout) begin
      @(posedge clk);
      waited++;
    end
    if (pop_interval >= 0) begin
      report_error($sformatf(
                   "%s: stream %0d word %0d never left the buffer", name, pop_interval, pop_word));
    end
  endtask

  // The status after the run shows the last stream of the run complete
  task automatic check_final_status(input string name, input int unsigned first,
                                    input int unsigned last);
    stream_status_t expected;
    expected = '0;
    for (int unsigned r = first; r <= last; r++) begin
      if (topup_d[r] != 0) begin
        expected = '{active: 1'b0, interval: 4'(r), words: 16'(topup_len[r])};
      end
    end
    if (store_access_stream != expected) begin
      report_error(
          $sformatf(
          "%s: stream status %h after the run, expected %h", name, store_access_stream, expected));
    end
  endtask

  // Runs records first to last with every stream, clean
  task automatic run_topup(input string name, input int unsigned first, input int unsigned last,
                           input int unsigned expect_corrected);
    send_start(first, last);
    wait_presented(name, last - first + 1);
    wait_streams(name);
    settle(60);
    if (store_seq_record.head_valid) begin
      report_error($sformatf("%s: a record past the last one", name));
    end
    if (store_decomp_stream.valid || read_interval >= 0) begin
      report_error($sformatf("%s: stream words left", name));
    end
    if (uncorrectable_pulses + bad_header_pulses + index_error_pulses != 0) begin
      report_error($sformatf("%s: unexpected error pulses", name));
    end
    if (corrected_pulses != expect_corrected) begin
      report_error($sformatf(
                   "%s: %0d corrections, expected %0d", name, corrected_pulses, expect_corrected));
    end
    check_final_status(name, first, last);
    send_stop();
    settle(20);
    check_final_status($sformatf("%s, after the exit", name), first, last);
  endtask

  // Runs into a bad stream word of record bad_record, word bad_word
  task automatic run_stream_error(input string name, input int unsigned last,
                                  input int unsigned bad_record, input int unsigned bad_word,
                                  input int unsigned expect_uncorrectable,
                                  input int unsigned expect_bad);
    int unsigned waited;
    send_start(0, last);
    waited = 0;
    while (!error_seen && waited < StreamTimeout) begin
      @(posedge clk);
      waited++;
    end
    settle(300);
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
    if (pop_interval != int'(bad_record) || pop_word != bad_word) begin
      report_error($sformatf(
                   "%s: pops stopped at stream %0d word %0d, expected %0d word %0d",
                   name,
                   pop_interval,
                   pop_word,
                   bad_record,
                   bad_word
                   ));
    end
    send_stop();
    settle(20);
  endtask

  task automatic topup_defaults();
    apply_reset(2);
    topup_run          = 1'b1;
    restream_on_flush  = 1'b0;
    priority_check     = 1'b0;
    pop_mode           = PopRandom;
    pop_delay_max      = 6;
    latency_min        = 1;
    latency_max        = 6;
    consumer_delay_max = 8;
  endtask

  task automatic topup_done();
    topup_run                  = 1'b0;
    restream_on_flush          = 1'b0;
    priority_check             = 1'b0;
    pop_mode                   = PopNever;
    latency_min                = 1;
    latency_max                = 6;
    consumer_delay_max         = 8;
    store_len_cfg.pattern_last = 8'd255;
    store_len_cfg.shift_len    = '0;
    build_image(16);
  endtask

  // Legal top-up words, the streams in order, and images without streams
  task automatic topup_records_case();
    int unsigned shift_len;
    topup_defaults();

    // Start in the first cycle after reset, every record with a stream
    build_topup_image(16, 4, 8, 100);
    run_topup("every record top-up", 0, 15, 0);

    // The edges of every field
    build_topup_image(16, 6, 13, 0);
    put_stream(0, 1, 1);
    put_stream(1, 6, 8);
    put_stream(2, 5, 1);
    put_stream(4, 6, 2);
    put_topup(5, 3, 4, 'h1_0000 - stream_words(3, 4), stream_words(3, 4));
    put_stream(7, 6, 4);
    image[record_addr(8, 0)][18:16] = 3'd5;
    if (stream_words(1, 1) != 1 || stream_words(5, 1) != 2) begin
      report_error("edge image: unexpected stream lengths");
    end
    run_topup("field edges", 0, 9, 0);

    // D*L*C a multiple of 64, so the last word has no bit left over
    build_topup_image(16, 8, 16, 0);
    put_stream(0, 8, 8);
    put_stream(1, 4, 1);
    put_stream(2, 2, 2);
    run_topup("whole words", 0, 3, 0);

    // A version 0x02 image without a stream, and streams of every shift length
    build_topup_image(16, 4, 8, 0);
    stream_reads = 0;
    run_topup("no stream", 0, 15, 0);
    if (stream_reads != 0) report_error("no stream: a stream was read");
    for (int unsigned trial = 0; trial < 6; trial++) begin
      shift_len = (trial == 0) ? 200 : (trial == 1) ? 1 : $urandom_range(2, 199);
      build_topup_image(16, 3, shift_len, 70);
      run_topup($sformatf("shift length %0d", shift_len), 0, 5, 0);
    end

    // Version 0x01: word 12 is not read, even when the image holds one
    build_topup_image(16, 4, 8, 100);
    image[0]     = header_word(32'h5556_4C42, 8'h01, 5'd16);
    record_words = RecordWords;
    for (int unsigned r = 0; r < NumRecords; r++) begin
      topup_d[r] = 0;
    end
    stream_reads = 0;
    run_topup("version 0x01 with a word 12", 0, 15, 0);
    if (stream_reads != 0) report_error("version 0x01: a stream was read");

    // The status is 0 from START, with the streams of the last run behind it
    build_topup_image(16, 4, 8, 100);
    pop_mode = PopNever;
    send_start(2, 5);
    @(negedge clk);
    if (store_access_stream != '0) report_error("stream status not cleared by START");
    settle(300);
    if (!store_seq_record.head_valid || reads_ahead == 0) begin
      report_error("status at start: the first record and stream words did not come");
    end
    if (store_access_stream != '0) report_error("stream status before the first pop");
    pop_mode = PopRandom;
    wait_presented("status at start", 4);
    wait_streams("status at start");
    settle(40);
    check_final_status("status at start", 2, 5);
    send_stop();
    settle(20);
    apply_reset(2);
    if (store_access_stream != '0) report_error("stream status not cleared by reset");
    topup_done();
  endtask

  // Each illegal word 12, found at record 3 of a run of 0 to 7
  task automatic topup_word_case();
    int unsigned len;
    int unsigned illegal_channels[7] = '{0, 3, 5, 6, 7, 9, 15};
    int unsigned reserved_bits   [6] = '{9, 12, 15, 20, 25, 31};
    topup_defaults();
    pop_mode = PopAtOnce;

    build_topup_image(16, 8, 8, 100);
    put_stream(3, 9, 1);
    run_error("D above P", 0, 7, 3, 0, 1, 0);
    build_topup_image(16, 8, 8, 100);
    put_topup(3, 511, 8, StreamBase + 3 * StreamStride, 511);
    run_error("D of 511", 0, 7, 3, 0, 1, 0);
    foreach (illegal_channels[n]) begin
      build_topup_image(16, 8, 8, 100);
      put_topup(3, 4, illegal_channels[n], StreamBase + 3 * StreamStride,
                (illegal_channels[n] == 0) ? 1 : stream_words(4, illegal_channels[n]));
      run_error($sformatf("C of %0d", illegal_channels[n]), 0, 7, 3, 0, 1, 0);
    end

    // D of 0 with any other bit set
    for (int unsigned bit_index = 9; bit_index < 64; bit_index += 3) begin
      build_topup_image(16, 8, 8, 100);
      put_random(3);
      image[record_addr(3, REC_WORD_TOPUP)][bit_index] = 1'b1;
      run_error($sformatf("D of 0 with bit %0d", bit_index), 0, 7, 3, 0, 1, 0);
    end

    // Reserved bits with a stream
    foreach (reserved_bits[n]) begin
      build_topup_image(16, 8, 8, 100);
      image[record_addr(3, REC_WORD_TOPUP)][reserved_bits[n]] = 1'b1;
      run_error($sformatf("reserved bit %0d", reserved_bits[n]), 0, 7, 3, 0, 1, 0);
    end

    // Length 0, and a stream past the top of the OTP
    build_topup_image(16, 8, 8, 100);
    put_topup(3, 4, 2, StreamBase, 0);
    run_error("length 0", 0, 7, 3, 0, 1, 0);
    build_topup_image(16, 8, 8, 100);
    len = stream_words(7, 8);
    put_topup(3, 7, 8, 'h1_0000 - len + 1, len);
    run_error("past the top", 0, 7, 3, 0, 1, 0);
    build_topup_image(16, 8, 8, 100);
    put_topup(3, 7, 8, 'hFFFF, len);
    run_error("last address", 0, 7, 3, 0, 1, 0);

    // LOW_TOGGLE with a stream, and without one
    for (int unsigned share = 1; share < 8; share += 3) begin
      build_topup_image(16, 8, 8, 100);
      image[record_addr(3, 0)][18:16] = 3'(share);
      run_error($sformatf("LOW_TOGGLE %0d with a stream", share), 0, 7, 3, 0, 1, 0);
    end
    build_topup_image(16, 8, 8, 100);
    put_random(3);
    image[record_addr(3, 0)][18:16] = 3'd7;
    run_topup("LOW_TOGGLE 7 without a stream", 0, 7, 0);
    topup_done();
  endtask

  // Lengths off by one word each way, for several products D*L*C
  task automatic topup_length_case();
    int unsigned d;
    int unsigned c;
    int unsigned len;
    topup_defaults();
    pop_mode = PopAtOnce;
    for (int unsigned trial = 0; trial < 8; trial++) begin
      int unsigned shift_len;
      shift_len = (trial < 2) ? 64 : $urandom_range(3, 60);
      build_topup_image(16, 8, shift_len, 100);
      d   = (trial == 0) ? 1 : $urandom_range(1, 8);
      c   = (trial == 0) ? 1 : pick_channels();
      len = stream_words(d, c);
      put_stream(2, d, c);
      run_topup($sformatf("exact length %0d (D %0d L %0d C %0d)", len, d, shift_len, c), 0, 4, 0);
      put_topup(2, d, c, StreamBase + 2 * StreamStride, len + 1);
      run_error($sformatf("one word long (D %0d L %0d C %0d)", d, shift_len, c), 0, 4, 2, 0, 1, 0);
      if (len > 1) begin
        put_topup(2, d, c, StreamBase + 2 * StreamStride, len - 1);
        run_error($sformatf("one word short (D %0d L %0d C %0d)", d, shift_len, c), 0, 4, 2, 0, 1,
                  0);
      end
    end

    // One bit over a whole word, and the lengths around the largest stream
    build_topup_image(16, 5, 13, 0);
    put_stream(1, 5, 1);
    run_topup("one bit over a word", 0, 2, 0);
    put_topup(1, 5, 1, StreamBase + StreamStride, 1);
    run_error("one bit over a word, one word short", 0, 2, 1, 0, 1, 0);
    build_topup_image(16, 256, 200, 0);
    put_stream(0, 256, 8);
    if (topup_len[0] != 6400) report_error("largest stream: length differs");
    run_topup("largest stream", 0, 0, 0);
    put_topup(0, 256, 8, StreamBase, 6401);
    run_error("largest stream, one word long", 0, 1, 0, 0, 1, 0);
    put_topup(0, 256, 8, StreamBase, 6399);
    run_error("largest stream, one word short", 0, 1, 0, 0, 1, 0);
    topup_done();
  endtask

  // A left-over bit of a stream's last word set, at the lowest and the
  // highest position, and the last stream bit itself set
  task automatic leftover_case();
    int unsigned bits;
    int unsigned last_bits;
    topup_defaults();
    pop_mode = PopAtOnce;
    for (int unsigned trial = 0; trial < 6; trial++) begin
      build_topup_image(16, 4, 12, 100);
      put_stream(2, 3, 1);
      bits      = 3 * 12 * 1;
      last_bits = bits - 64 * (topup_len[2] - 1);
      case (trial)
        0:       image[topup_addr[2]+topup_len[2]-1][last_bits] = 1'b1;
        1:       image[topup_addr[2]+topup_len[2]-1][63] = 1'b1;
        default: image[topup_addr[2]+topup_len[2]-1][$urandom_range(last_bits, 63)] = 1'b1;
      endcase
      run_stream_error($sformatf("left-over bit, trial %0d", trial), 5, 2, topup_len[2] - 1, 0, 1);
    end
    build_topup_image(16, 4, 12, 100);
    put_stream(2, 3, 4);
    bits                                             = 3 * 12 * 4;
    last_bits                                        = bits - 64 * (topup_len[2] - 1);
    image[topup_addr[2]+topup_len[2]-1][last_bits-1] = 1'b1;
    run_topup("last stream bit set", 0, 5, 0);
    topup_done();
  endtask

  // Stream words with single-bit errors, uncorrectable words and read errors
  task automatic stream_errors_case();
    int unsigned flips;
    topup_defaults();
    build_topup_image(16, 6, 20, 100);
    for (int unsigned r = 0; r < 8; r++) begin
      flip_mask[topup_addr[r]+topup_len[r]-1] = one_bit($urandom_range(0, CodeBits - 1));
    end
    flip_mask[topup_addr[3]] = one_bit(70);
    flips                    = flip_mask.num();
    run_topup("single errors in streams", 0, 7, flips);

    build_topup_image(16, 6, 20, 100);
    put_stream(4, 6, 8);
    flip_mask[topup_addr[4]+5] = one_bit(3) | one_bit(44);
    run_stream_error("double error in a stream word", 7, 4, 5, 1, 0);
    build_topup_image(16, 6, 20, 100);
    put_stream(1, 6, 8);
    rerror_at[topup_addr[1]] = 1'b1;
    run_stream_error("read error on a stream's first word", 7, 1, 0, 1, 0);
    build_topup_image(16, 6, 20, 100);
    put_stream(6, 6, 8);
    flip_mask[topup_addr[6]+topup_len[6]-1] = one_bit(64) | one_bit(65);
    run_stream_error("double error in a stream's last word", 7, 6, topup_len[6] - 1, 1, 0);
    topup_done();
  endtask

  // Streams of random plans, consumers and OTP speeds, in order
  task automatic stream_order_case();
    int unsigned first;
    int unsigned last;
    topup_defaults();
    for (int unsigned trial = 0; trial < 12; trial++) begin
      first              = $urandom_range(0, 10);
      last               = $urandom_range(first, 15);
      pop_delay_max      = (trial % 3 == 0) ? 0 : (trial % 3 == 1) ? 8 : 60;
      consumer_delay_max = (trial % 2 == 0) ? 4 : 300;
      build_topup_image(16, $urandom_range(1, 12), $urandom_range(1, 40), 60);
      run_topup($sformatf("order, trial %0d", trial), first, last, 0);
    end
    topup_done();
  endtask

  // Stream words go ahead of table and record words
  task automatic stream_priority_case();
    bit stalled;
    topup_defaults();
    pop_mode        = PopAtOnce;
    priority_check  = 1'b1;
    started_valid_m = 1'b0;
    diag_index_m    = -1;
    for (int unsigned trial = 0; trial < 6; trial++) begin
      build_topup_image(16, 6, 32, 80);
      build_tables(6, 80, 4, 1'b0);
      expect_tables(0, 7, -1);
      stream_reads = 0;
      run_topup($sformatf("priority, trial %0d", trial), 0, 7, 0);
      if (stream_reads == 0) report_error("priority: no stream read");
    end
    topup_done();
  endtask

  // Streams are read up to four words ahead, across the end of a stream, and
  // record reads go on while the buffer is full
  task automatic stream_prefetch_case();
    int unsigned ahead;
    topup_defaults();
    pop_mode           = PopNever;
    consumer_delay_max = 0;

    // Two short streams fill the buffer together
    build_topup_image(16, 8, 16, 0);
    put_stream(0, 2, 4);
    put_stream(1, 3, 4);
    put_stream(2, 8, 8);
    if (topup_len[0] != 2 || topup_len[1] != 3) report_error("prefetch: lengths differ");
    send_start(0, 3);
    settle(400);
    if (reads_ahead != 4 || read_interval != 1 || read_word != 2) begin
      report_error($sformatf(
                   "prefetch: %0d words ahead, next stream %0d word %0d",
                   reads_ahead,
                   read_interval,
                   read_word
                   ));
    end
    if (!word12_seen[1]) report_error("prefetch: record 1 not read with the buffer full");
    for (int unsigned n = 0; n < 20; n++) begin
      pop_budget = 1;
      pop_mode   = PopCount;
      settle(200);
      ahead = 0;
      for (int unsigned r = 0; r < 3; r++) begin
        if (pop_interval >= 0 && int'(r) >= pop_interval) ahead += topup_len[r];
      end
      if (pop_interval >= 0) ahead -= pop_word;
      if (ahead > BufferWords) ahead = BufferWords;
      if (reads_ahead != ahead) begin
        report_error($sformatf(
                     "prefetch: %0d words ahead after pop %0d, expected %0d", reads_ahead, n, ahead
                     ));
      end
    end
    pop_mode = PopRandom;
    wait_presented("prefetch", 4);
    wait_streams("prefetch");
    send_stop();
    settle(20);

    // The stream after a pseudo-random record waits for its own record
    pop_mode = PopNever;
    build_topup_image(16, 8, 16, 0);
    put_stream(0, 1, 4);
    put_random(1);
    put_stream(2, 8, 2);
    send_start(0, 3);
    settle(400);
    if (reads_ahead != 1 || read_interval != 2 || word12_seen[2]) begin
      report_error($sformatf(
                   "prefetch past a random record: %0d words ahead, next stream %0d",
                   reads_ahead,
                   read_interval
                   ));
    end
    pop_mode = PopAtOnce;
    settle(400);
    if (read_interval == 2 && read_word == 0) begin
      report_error("prefetch past a random record: stream 2 not read once its record came");
    end
    pop_mode = PopRandom;
    wait_presented("prefetch past a random record", 4);
    wait_streams("prefetch past a random record");
    send_stop();
    settle(20);
    topup_done();
  endtask

  // Flushes at every event: with START, a retry, a re-run and an exit, on
  // their own at random points, and a reset
  int unsigned flush_in_flight;
  int unsigned flush_full;
  int unsigned flush_empty;
  int unsigned flush_with_answer;
  int unsigned flush_with_pop;
  int unsigned flush_between;

  // Coverage of the flush points only, no expectation is taken from here
  always @(posedge clk) begin
    if (rst_n && ctrl_stream_flush && topup_run) begin
      if (u_dut.u_stream.inflight_q != 0) flush_in_flight++;
      if (u_dut.u_stream.buffer_count_q == 4) flush_full++;
      if (u_dut.u_stream.buffer_count_q == 0) flush_empty++;
      if (u_dut.read_rsp_valid && u_dut.read_rsp_tag.kind == STORE_READ_STREAM) begin
        flush_with_answer++;
      end
      if (decomp_store_pop.pop) flush_with_pop++;
      if (!u_dut.u_stream.walk_active_q) flush_between++;
    end
  end

  task automatic lone_flush();
    ctrl_stream_flush <= 1'b1;
    @(posedge clk);
    ctrl_stream_flush <= 1'b0;
  endtask

  task automatic stream_flush_case();
    stream_status_t status_before;
    int unsigned    first;
    topup_defaults();
    restream_on_flush = 1'b1;
    flush_in_flight   = 0;
    flush_full        = 0;
    flush_empty       = 0;
    flush_with_answer = 0;
    flush_with_pop    = 0;
    flush_between     = 0;

    // Flushes on their own, at random points of long streams
    for (int unsigned trial = 0; trial < 8; trial++) begin
      pop_delay_max = (trial % 2 == 0) ? 3 : 40;
      build_topup_image(16, 8, 32, 80);
      send_start(0, 7);
      @(negedge clk);
      for (int unsigned n = 0; n < 30 && pop_interval >= 0; n++) begin
        settle($urandom_range(1, 60));
        @(negedge clk);
        status_before = store_access_stream;
        lone_flush();
        @(negedge clk);
        if (store_decomp_stream.valid) report_error("flush: buffer not empty");
        if (store_access_stream != status_before) report_error("flush: stream status changed");
      end
      wait_presented("flush on its own", 8);
      wait_streams("flush on its own");
      settle(40);
      if (uncorrectable_pulses + bad_header_pulses + index_error_pulses != 0) begin
        report_error("flush on its own: error pulses");
      end
      send_stop();
      settle(20);
    end

    // A new START in mid-stream
    for (int unsigned trial = 0; trial < 6; trial++) begin
      build_topup_image(16, 6, 40, 80);
      send_start(0, 9);
      settle($urandom_range(20, 600));
      send_stop();
      settle(20);
      first = $urandom_range(0, 5);
      run_topup("START in mid-stream", first, first + 4, 0);
    end

    // An exit in mid-stream leaves nothing in the buffer and the status as
    // it was
    for (int unsigned trial = 0; trial < 6; trial++) begin
      build_topup_image(16, 6, 40, 80);
      send_start(0, 9);
      settle($urandom_range(20, 600));
      @(negedge clk);
      status_before = store_access_stream;
      send_stop();

      // A read seen at the exit's own edge was made before it
      @(negedge clk);
      stream_reads = 0;
      settle(200);
      if (store_decomp_stream.valid || stream_reads != 0) begin
        report_error("exit: stream words after the exit");
      end
      if (store_access_stream != status_before) report_error("exit: stream status changed");
    end

    // A reset in mid-stream
    for (int unsigned trial = 0; trial < 4; trial++) begin
      build_topup_image(16, 6, 40, 80);
      send_start(0, 9);
      settle($urandom_range(20, 600));
      apply_reset($urandom_range(1, 3));
      if (store_decomp_stream.valid || store_access_stream != '0) begin
        report_error("reset: stream buffer or status not cleared");
      end
      run_topup("after a reset in mid-stream", 0, 5, 0);
    end

    $display(
        "flushes: %0d with reads in flight, %0d full, %0d empty, %0d with an answer, %0d with a pop, %0d between streams",
        flush_in_flight, flush_full, flush_empty, flush_with_answer, flush_with_pop, flush_between);
    if (flush_in_flight == 0 || flush_full == 0 || flush_empty == 0 || flush_with_answer == 0 ||
        flush_with_pop == 0 || flush_between == 0) begin
      report_error("flush: a flush point was never reached");
    end
    topup_done();
  endtask

  // A retry or a re-run restarts the streams from the interval's own
  task automatic stream_retry_case();
    int unsigned retry_interval;
    topup_defaults();
    restream_on_flush = 1'b1;
    for (int unsigned trial = 0; trial < 12; trial++) begin
      bit rerun;
      rerun = trial % 2 == 1;
      build_topup_image(16, 6, 24, 80);
      build_tables(6, 0, 1, rerun);
      expect_tables(0, 7, -1);
      send_start(0, 7);
      wait_presented("retry lead-in", $urandom_range(1, 5));
      settle($urandom_range(0, 80));
      retry_interval = (consumer_next > 0) ? consumer_next - 1 : 0;
      ctrl_diag <= rerun;
      send_restart(retry_interval);
      expect_tables(retry_interval, 7, rerun ? int'(retry_interval) : -1);
      if (store_decomp_stream.valid) report_error("retry: buffer not empty after the restart");
      wait_presented("after the retry", 8 - retry_interval);
      wait_streams("after the retry");
      settle(60);
      if (uncorrectable_pulses + bad_header_pulses + index_error_pulses != 0) begin
        report_error("retry: error pulses");
      end
      check_final_status("retry", retry_interval, 7);
      if (rerun && diag_expect.size() != run_patterns - 1) begin
        report_error("re-run: the first diagnostic word was not read");
      end
      send_stop();
      settle(20);
    end
    topup_done();
  endtask

  // A slow OTP: the streams and records still come, in order
  task automatic stream_slow_case();
    topup_defaults();
    latency_min = 40;
    latency_max = 120;
    for (int unsigned trial = 0; trial < 3; trial++) begin
      pop_delay_max = (trial == 0) ? 0 : 200;
      build_topup_image(16, 4, 16, 70);
      run_topup($sformatf("slow OTP, trial %0d", trial), 2, 9, 0);
    end
    restream_on_flush = 1'b1;
    build_topup_image(16, 4, 16, 100);
    send_start(0, 5);
    for (int unsigned n = 0; n < 10; n++) begin
      settle($urandom_range(50, 400));
      lone_flush();
    end
    wait_presented("slow OTP with flushes", 6);
    wait_streams("slow OTP with flushes");
    send_stop();
    settle(200);
    topup_done();
  endtask

  // Each case starts from a reset, with its own watchdog count
  task automatic start_case(input string name);
    $display("case %s", name);
    case_start_cycle = cycle_count;
    idle_ctrl();
    consumer_enable = 1'b0;
    clear_counts();
    build_image(16);
    apply_reset(5);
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
    if (!(TestCase inside {"", "records", "errors", "restart", "saturation", "overrides",
            "manufacturing", "topup_records", "topup_word", "topup_length", "leftover",
            "stream_errors", "stream_order", "stream_priority", "stream_prefetch", "stream_flush",
            "stream_retry", "stream_slow", "table_rate", "table_start_order", "error_ready"})) begin
      $display("FAIL: no case %s", TestCase);
      $fatal(1);
    end
    idle_ctrl();
    ctrl_release               = 1'b0;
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

    if (TestCase inside {"", "records"}) begin
      start_case("records");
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
            "corrected_count %0d, expected %0d", store_guard_status.corrected_count, expected_count
            ));
      end

    end

    if (TestCase inside {"", "errors"}) begin
      start_case("errors");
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
      // Both errors in the check bits leave a good header in the data bits,
      // which must not pass for a read header
      build_image(16);
      flip_mask[0] = one_bit(64) | one_bit(65);
      run_error("double in header check bits", 0, 7, -1, 1, 0, 0);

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

    end

    if (TestCase inside {"", "restart"}) begin
      start_case("restart");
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

    end

    if (TestCase inside {"", "saturation"}) begin
      start_case("saturation");
      // Saturation of the corrected count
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
                     "corrected_count %0d, expected saturation", store_guard_status.corrected_count
                     ));
      end

    end

    if (TestCase inside {"", "overrides"}) begin
      start_case("overrides");
      // Override tables and diagnostic words
      override_tests();

    end

    if (TestCase inside {"", "table_rate"}) begin
      start_case("table_rate");
      table_rate_case("table_rate", 1'b0);
    end

    if (TestCase inside {"", "table_start_order"}) begin
      start_case("table_start_order");
      table_rate_case("table_start_order", 1'b1);
    end

    if (TestCase inside {"", "error_ready"}) begin
      start_case("error_ready");
      error_ready_case();
    end

    if (TestCase inside {"", "manufacturing"}) begin
      start_case("manufacturing");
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
    end

    if (TestCase inside {"", "topup_records"}) begin
      start_case("topup_records");
      topup_records_case();
    end

    if (TestCase inside {"", "topup_word"}) begin
      start_case("topup_word");
      topup_word_case();
    end

    if (TestCase inside {"", "topup_length"}) begin
      start_case("topup_length");
      topup_length_case();
    end

    if (TestCase inside {"", "leftover"}) begin
      start_case("leftover");
      leftover_case();
    end

    if (TestCase inside {"", "stream_errors"}) begin
      start_case("stream_errors");
      stream_errors_case();
    end

    if (TestCase inside {"", "stream_order"}) begin
      start_case("stream_order");
      stream_order_case();
    end

    if (TestCase inside {"", "stream_priority"}) begin
      start_case("stream_priority");
      stream_priority_case();
    end

    if (TestCase inside {"", "stream_prefetch"}) begin
      start_case("stream_prefetch");
      stream_prefetch_case();
    end

    if (TestCase inside {"", "stream_flush"}) begin
      start_case("stream_flush");
      stream_flush_case();
    end

    if (TestCase inside {"", "stream_retry"}) begin
      start_case("stream_retry");
      stream_retry_case();
    end

    if (TestCase inside {"", "stream_slow"}) begin
      start_case("stream_slow");
      stream_slow_case();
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
