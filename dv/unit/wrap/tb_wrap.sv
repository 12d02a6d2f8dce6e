// Wrapper testbench
//
// We run the clock gate, the synchronizers and the handshake in one bench. The
// handshake sees random traffic from a tck clock at a random ratio to clk, with
// trst_n and rst_n pulsed alone at rest, mid-access, just after an executed
// request, between the answer and its acknowledge and while the acknowledge
// crosses to tck, and an access in the first tck cycle after each reset. A
// scoreboard keyed by a request tag checks that every access runs at most once on the clk
// side with the data that tck sent, and that tck gets the expected response.
// The clk-side responder answers zero to two cycles after the execute pulse.
module tb_wrap;
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned TagWidth = 12;
  localparam int unsigned ReqWidth = 32;
  localparam int unsigned RspWidth = 32;
  localparam logic [RspWidth-1:0] RspStale = 32'hE000_0001;
  localparam int unsigned SyncWidth = 4;
  localparam int unsigned SyncStages = 3;
  localparam logic [SyncWidth-1:0] SyncResetValue = 4'b1010;
  localparam int unsigned ClkHalfPeriod = 1562;
  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned TrafficCount = 400;

  // Clocks and resets
  logic            clk = 1'b0;
  logic            tck = 1'b0;
  logic            rst_n = 1'b1;
  logic            trst_n = 1'b1;
  int unsigned     tck_half_period;
  int unsigned     seed = 1;
  int unsigned     error_count = 0;
  longint unsigned clk_cycle_count = 0;

  always #(ClkHalfPeriod) clk = ~clk;

  initial begin
    forever begin
      #(tck_half_period + $urandom_range(0, 97)) tck = ~tck;
    end
  end

  always @(posedge clk) begin
    clk_cycle_count <= clk_cycle_count + 1;
    if (clk_cycle_count > WatchdogCycles) begin
      $display("FAIL: cycle watchdog after %0d clk cycles", clk_cycle_count);
      $fatal(1);
    end
  end

  task automatic report_error(input string message);
    error_count++;
    $display("ERROR at %0t: %s", $time, message);
  endtask

  // Handshake under test
  logic                tck_req_valid = 1'b0;
  logic [ReqWidth-1:0] tck_req_data = '0;
  logic                tck_busy;
  logic                tck_rsp_valid;
  logic [RspWidth-1:0] tck_rsp_data;
  logic                clk_req_valid;
  logic [ReqWidth-1:0] clk_req_data;
  logic                clk_rsp_valid;
  logic [RspWidth-1:0] clk_rsp_data;

  uvl_handshake #(
      .REQ_WIDTH(ReqWidth),
      .RSP_WIDTH(RspWidth),
      .RSP_STALE(RspStale)
  ) u_handshake (
      .tck          (tck),
      .trst_n       (trst_n),
      .tck_req_valid(tck_req_valid),
      .tck_req_data (tck_req_data),
      .tck_busy     (tck_busy),
      .tck_rsp_valid(tck_rsp_valid),
      .tck_rsp_data (tck_rsp_data),
      .clk          (clk),
      .rst_n        (rst_n),
      .clk_req_valid(clk_req_valid),
      .clk_req_data (clk_req_data),
      .clk_rsp_valid(clk_rsp_valid),
      .clk_rsp_data (clk_rsp_data)
  );

  bind uvl_handshake uvl_cover_handshake u_cover_handshake (.*);
  bind uvl_handshake uvl_handshake_check #(
      .REQ_WIDTH(REQ_WIDTH),
      .RSP_WIDTH(RSP_WIDTH)
  ) u_handshake_check (.*);

  // Response function of the clk-side responder
  function automatic logic [RspWidth-1:0] response_of(input logic [ReqWidth-1:0] request);
    return {request[15:0], request[31:16]} ^ 32'h5A3C_96E1;
  endfunction

  // Responder answers after a random delay and drives noise otherwise
  int unsigned responder_delay;
  logic        responder_busy = 1'b0;
  int unsigned responder_left;
  logic        responder_answer;

  always_comb begin
    responder_answer = (clk_req_valid && responder_delay == 0) ||
        (responder_busy && responder_left == 0);
    clk_rsp_valid = responder_answer;
    if (responder_answer) begin
      clk_rsp_data = response_of(clk_req_data);
    end else begin
      clk_rsp_data = {clk_cycle_count[15:0], ~clk_cycle_count[15:0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      responder_busy  <= 1'b0;
      responder_delay <= $urandom_range(0, 2);
    end else if (clk_req_valid && !responder_answer) begin
      responder_busy <= 1'b1;
      responder_left <= responder_delay - 1;
    end else if (responder_answer) begin
      responder_busy  <= 1'b0;
      responder_delay <= $urandom_range(0, 2);
    end else if (responder_busy) begin
      responder_left <= responder_left - 1;
    end
  end

  // Scoreboard
  int unsigned                executed_count       [int unsigned];
  logic        [ReqWidth-1:0] sent_data            [int unsigned];
  int unsigned                execute_total = 0;
  int unsigned                response_total = 0;
  int unsigned                dropped_total = 0;
  logic                       clk_exec_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && clk_req_valid) begin
      int unsigned tag;
      tag = int'(clk_req_data[ReqWidth-1-:TagWidth]);
      execute_total++;
      clk_exec_seen <= 1'b1;
      if (!sent_data.exists(tag)) begin
        report_error($sformatf("clk executed tag %0d that tck never sent", tag));
      end else if (sent_data[tag] !== clk_req_data) begin
        report_error($sformatf("clk executed tag %0d with wrong data %h", tag, clk_req_data));
      end
      if (executed_count.exists(tag)) begin
        executed_count[tag]++;
        report_error($sformatf("tag %0d executed %0d times", tag, executed_count[tag]));
      end else begin
        executed_count[tag] = 1;
      end
    end
  end

  // tck driver
  // The handshake takes requests and gives answers on the falling edge of tck,
  // so the driver changes its inputs and samples its outputs on the rising edge.
  int unsigned                next_tag = 1;
  logic                       response_seen;
  logic        [RspWidth-1:0] response_data;
  logic                       rst_event_in_access;

  always @(posedge tck) begin
    if (trst_n && tck_rsp_valid) begin
      response_seen <= 1'b1;
      response_data <= tck_rsp_data;
      response_total++;
    end
  end

  // Response word holds between responses
  logic [RspWidth-1:0] held_response;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      held_response <= '0;
    end else begin
      if (!tck_rsp_valid && tck_rsp_data !== held_response) begin
        report_error($sformatf("response word changed to %h between responses", tck_rsp_data));
      end
      if (tck_rsp_valid) begin
        held_response <= tck_rsp_data;
      end
    end
  end

  // Offers an access from the next rising edge of tck to the falling edge after
  // it, and returns its tag at that falling edge
  task automatic send_request(output int unsigned tag);
    logic [ReqWidth-1:0] data;
    tag = next_tag;
    next_tag++;
    data           = {tag[TagWidth-1:0], (ReqWidth - TagWidth)'($urandom())};
    sent_data[tag] = data;
    response_seen  = 1'b0;
    @(posedge tck);
    if (tck_busy) begin
      report_error($sformatf("tag %0d offered while busy", tag));
    end
    tck_req_valid <= 1'b1;
    tck_req_data  <= data;
    @(negedge tck);
    tck_req_valid <= 1'b0;
    tck_req_data  <= $urandom();
  endtask

  // Waits for the response of an access and checks it
  task automatic finish_request(input int unsigned tag, input bit drop_allowed);
    int unsigned waited = 0;
    while (!response_seen) begin
      @(posedge tck);
      if (!response_seen && !tck_rsp_valid && !tck_busy) begin
        report_error($sformatf("tck side not busy while tag %0d is in flight", tag));
      end
      @(negedge tck);
      waited++;
      if (waited > 200) begin
        report_error($sformatf("no response for tag %0d", tag));
        return;
      end
    end
    @(negedge tck);
    if (response_data === response_of(sent_data[tag])) begin
      if (!executed_count.exists(tag)) begin
        report_error($sformatf("tag %0d answered but never executed", tag));
      end
    end else if (drop_allowed && response_data === RspStale) begin
      dropped_total++;
    end else begin
      report_error(
          $sformatf(
          "tag %0d response %h expected %h", tag, response_data, response_of(sent_data[tag])));
    end
  endtask

  task automatic wait_idle();
    int unsigned waited = 0;
    while (tck_busy) begin
      @(posedge tck);
      waited++;
      if (waited > 200) begin
        report_error("tck side stuck busy");
        return;
      end
    end
  endtask

  task automatic full_access(input bit drop_allowed);
    int unsigned tag;
    wait_idle();
    @(negedge tck);
    send_request(tag);
    finish_request(tag, drop_allowed);
    if (!drop_allowed && !executed_count.exists(tag)) begin
      report_error($sformatf("tag %0d not executed", tag));
    end
  endtask

  // Resets one domain alone, asynchronously to both clocks
  task automatic pulse_trst(input int unsigned width);
    #($urandom_range(1, 9000));
    trst_n = 1'b0;
    #(width);
    trst_n = 1'b1;
  endtask

  task automatic pulse_rst(input int unsigned width);
    #($urandom_range(1, 3000));
    rst_n = 1'b0;
    #(width);
    rst_n = 1'b1;
  endtask

  // Handshake scenarios
  task automatic run_random_traffic(input int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      repeat ($urandom_range(0, 3)) @(posedge tck);
      full_access(1'b0);
    end
  endtask

  task automatic run_trst_at_rest();
    int unsigned executed_before;
    executed_before = execute_total;
    wait_idle();
    repeat (4) @(posedge tck);
    pulse_trst($urandom_range(200, 60000));
    @(posedge tck);
    if (execute_total != executed_before) begin
      report_error("trst_n at rest caused an execution");
    end
    // Access in the first tck cycle after release
    @(negedge tck);
    full_access(1'b0);
  endtask

  task automatic run_trst_mid_access(input int unsigned delay_cycles);
    int unsigned tag;
    int unsigned responses_before;
    wait_idle();
    @(negedge tck);
    send_request(tag);
    repeat (delay_cycles) @(posedge tck);
    #($urandom_range(1, 9000));
    trst_n           = 1'b0;
    responses_before = response_total;
    #($urandom_range(200, 60000));
    trst_n = 1'b1;
    // First-cycle access after release, must not take the stale acknowledge
    @(negedge tck);
    send_request(tag);
    finish_request(tag, 1'b0);
    if (!executed_count.exists(tag)) begin
      report_error($sformatf("tag %0d after trst_n not executed", tag));
    end
    if (response_total != responses_before + 1) begin
      report_error("response for an access cut by trst_n reached tck");
    end
  endtask

  task automatic run_rst_mid_access(input int unsigned delay_clk);
    int unsigned tag;
    wait_idle();
    @(negedge tck);
    send_request(tag);
    repeat (delay_clk) @(posedge clk);
    pulse_rst($urandom_range(100, 20000));
    finish_request(tag, 1'b1);
    // Access in the first tck cycle after release
    @(negedge tck);
    full_access(1'b1);
    full_access(1'b0);
  endtask

  task automatic run_rst_after_execute();
    int unsigned tag;
    int unsigned executed_before;
    wait_idle();
    @(negedge tck);
    send_request(tag);
    clk_exec_seen   = 1'b0;
    executed_before = execute_total;
    wait (clk_exec_seen);
    @(negedge clk);
    if (response_seen) begin
      report_error("tck saw the acknowledge before rst_n could be applied");
    end
    rst_n = 1'b0;
    #($urandom_range(100, 4000));
    rst_n = 1'b1;
    finish_request(tag, 1'b1);
    if (execute_total != executed_before + 1) begin
      report_error($sformatf(
                   "request executed %0d times around rst_n", execute_total - executed_before));
    end
    full_access(1'b0);
  endtask

  // rst_n while the acknowledge crosses to tck, swept in steps of a quarter
  // tck period over the two periods after it rises. The tck side must take the
  // whole answer or RSP_STALE, and the checker's a_answer_stable_to_capture
  // catches an answer word that moves while the tck side samples it.
  task automatic run_rst_in_answer(input int unsigned step);
    int unsigned tag;
    wait_idle();
    @(negedge tck);
    send_request(tag);
    wait (u_handshake.clk_tck_ack_level_q);
    #(step * tck_half_period / 2 + 1);
    rst_n = 1'b0;
    #($urandom_range(3, 8) * 2 * ClkHalfPeriod);
    rst_n = 1'b1;
    finish_request(tag, 1'b1);
    full_access(1'b0);
  endtask

  // rst_n in the clk cycle between the answer load and the acknowledge, swept
  // in steps of a quarter clk period. The stale flag that rst_n sets there
  // crosses to tck behind the answer word, so tck takes one or the other.
  task automatic run_rst_before_ack(input int unsigned step);
    int unsigned tag;
    int unsigned executed_before;
    wait_idle();
    @(negedge tck);
    send_request(tag);
    executed_before = execute_total;
    @(posedge clk iff u_handshake.clk_rsp_load);
    #(step * ClkHalfPeriod / 2 + 1);
    rst_n = 1'b0;
    #($urandom_range(1, 6) * 2 * ClkHalfPeriod);
    rst_n = 1'b1;
    finish_request(tag, 1'b1);
    if (execute_total != executed_before + 1) begin
      report_error($sformatf(
                   "request executed %0d times around rst_n", execute_total - executed_before));
    end
    // Access in the first tck cycle after the answer
    @(negedge tck);
    full_access(1'b0);
  endtask

  // Clock gate
  logic        gate_enable = 1'b0;
  logic        gate_test_enable = 1'b0;
  logic        gated_clk;
  int unsigned gate_expected = 0;
  int unsigned gate_observed = 0;
  realtime     gated_rise_time;
  logic        gated_rise_seen = 1'b0;

  uvl_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(gate_test_enable),
      .gated_clk  (gated_clk)
  );

  always @(posedge clk) begin
    if (gate_enable | gate_test_enable) begin
      gate_expected++;
    end
  end

  always @(posedge gated_clk) begin
    gate_observed++;
    gated_rise_time = $realtime;
    gated_rise_seen = 1'b1;
    if (!clk) begin
      report_error("gated clock rose while clk was low");
    end
  end

  always @(negedge gated_clk) begin
    if (gated_rise_seen && $realtime - gated_rise_time != ClkHalfPeriod) begin
      report_error($sformatf("gated pulse of %0t ps", $realtime - gated_rise_time));
    end
  end

  task automatic run_clock_gate(input int unsigned toggles);
    for (int unsigned index = 0; index < toggles; index++) begin
      repeat ($urandom_range(1, 4)) @(clk);
      #($urandom_range(1, ClkHalfPeriod - 1));
      if ($urandom_range(0, 7) == 0) begin
        gate_test_enable = ~gate_test_enable;
      end else begin
        gate_enable = ~gate_enable;
      end
    end
    gate_enable      = 1'b0;
    gate_test_enable = 1'b0;
    repeat (3) @(posedge clk);
    if (gate_observed != gate_expected) begin
      report_error($sformatf(
                   "clock gate gave %0d pulses, expected %0d", gate_observed, gate_expected));
    end
  endtask

  // Synchronizers
  logic [SyncWidth-1:0] sync_in = '0;
  logic [SyncWidth-1:0] sync_out;
  logic                 sync_async_rst_n = 1'b0;
  logic                 sync_rst_n;
  logic [SyncWidth-1:0] sync_history            [SyncStages];

  uvl_reset_sync #(
      .STAGES(SyncStages)
  ) u_reset_sync (
      .clk        (clk),
      .async_rst_n(sync_async_rst_n),
      .sync_rst_n (sync_rst_n)
  );

  uvl_sync #(
      .WIDTH      (SyncWidth),
      .STAGES     (SyncStages),
      .RESET_VALUE(SyncResetValue)
  ) u_sync (
      .clk     (clk),
      .rst_n   (sync_rst_n),
      .async_in(sync_in),
      .sync_out(sync_out)
  );

  task automatic run_synchronizers(input int unsigned cycles);
    // Reset assert is immediate, release takes SyncStages edges
    @(negedge clk);
    #($urandom_range(1, ClkHalfPeriod - 1));
    sync_async_rst_n = 1'b0;
    #1;
    if (sync_rst_n !== 1'b0) begin
      report_error("reset synchronizer did not assert at once");
    end
    if (sync_out !== SyncResetValue) begin
      report_error("synchronizer did not take its reset value");
    end
    @(negedge clk);
    sync_async_rst_n = 1'b1;
    for (int unsigned edge_index = 1; edge_index <= SyncStages; edge_index++) begin
      @(posedge clk);
      #1;
      if (sync_rst_n !== (edge_index == SyncStages)) begin
        report_error($sformatf("reset synchronizer is %b after %0d edges", sync_rst_n, edge_index));
      end
    end

    // Data appears after exactly SyncStages edges
    for (int unsigned index = 0; index < SyncStages; index++) begin
      sync_history[index] = SyncResetValue;
    end
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      #($urandom_range(1, ClkHalfPeriod - 2));
      sync_in = SyncWidth'($urandom());
      @(posedge clk);
      #1;
      for (int unsigned index = SyncStages - 1; index > 0; index--) begin
        sync_history[index] = sync_history[index-1];
      end
      sync_history[0] = sync_in;
      if (sync_out !== sync_history[SyncStages-1]) begin
        report_error($sformatf(
                     "synchronizer out %h expected %h", sync_out, sync_history[SyncStages-1]));
      end
    end
  endtask

  // Main sequence
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    tck_half_period = $urandom_range(12_500, 50_000);
    $display("seed %0d, clk half period %0d ps, tck half period %0d ps", seed, ClkHalfPeriod,
             tck_half_period);

    // The resets start high so that their falling edges reach the flops, which
    // otherwise keep their random initial state until a clock edge
    #(1);
    rst_n  = 1'b0;
    trst_n = 1'b0;
    #($urandom_range(5000, 20000));
    rst_n = 1'b1;
    #($urandom_range(0, 40000));
    trst_n = 1'b1;

    fork
      run_clock_gate(2000);
      run_synchronizers(500);
    join

    run_random_traffic(TrafficCount / 4);
    for (int unsigned round = 0; round < 6; round++) begin
      run_trst_at_rest();
      run_trst_mid_access($urandom_range(0, 2));
      run_trst_mid_access($urandom_range(3, 6));
      run_rst_mid_access($urandom_range(0, 3));
      run_rst_mid_access($urandom_range(4, 40));
      run_rst_after_execute();
      for (int unsigned step = 0; step < 8; step++) begin
        run_rst_in_answer(step);
      end
      for (int unsigned step = 0; step < 4; step++) begin
        run_rst_before_ack(step);
      end
      run_random_traffic(TrafficCount / 20);
    end
    run_random_traffic(TrafficCount / 4);

    $display("%0d executions, %0d responses, %0d dropped by rst_n, %0d gated pulses",
             execute_total, response_total, dropped_total, gate_observed);
    if (error_count != 0) begin
      $display("FAIL: %0d errors", error_count);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
