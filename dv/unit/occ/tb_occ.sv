// Clock controller unit test
module tb_occ;
  import uvl_pkg::*;

  bind uvl_occ uvl_cover_occ u_cover_occ (.*);
  bind uvl_occ uvl_occ_check u_occ_check (.*);

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int HANDOVER_GAP = 6;

  logic        clk;
  logic        clk_b;
  logic        rst_n;
  logic        rst_b_n;
  seq_occ_t    seq;
  isol_occ_t   isol;
  guard_isol_t guard;
  logic        part_clk_a;
  logic        part_clk_b;
  logic        tp_mode;
  occ_seq_t    occ_seq;
  occ_isol_t   occ_isol;
  occ_guard_t  occ_guard;
  occ_state_e  occ_state;

  uvl_occ u_dut (
      .clk             (clk),
      .clk_b           (clk_b),
      .rst_n           (rst_n),
      .rst_b_n         (rst_b_n),
      .seq_occ_ctrl    (seq),
      .isol_occ_ctrl   (isol),
      .guard_isol_force(guard),
      .part_clk_a      (part_clk_a),
      .part_clk_b      (part_clk_b),
      .tp_mode         (tp_mode),
      .occ_seq_status  (occ_seq),
      .occ_isol_status (occ_isol),
      .occ_guard_events(occ_guard),
      .occ_guard_state (occ_state)
  );

  int errors;
  int seed;

  function automatic void fail(input string what);
    errors++;
    if (errors < 30) $display("edge %0d: ERROR %s", edge_index, what);
  endfunction

  // Clocks
  // clk_b rises at every even clk edge. Stopping clk_b holds it low.
  int edge_index;
  bit clk_b_run;
  time clk_rise_time, clk_fall_time, clk_b_rise_time, clk_b_fall_time;

  initial begin
    clk        = 1'b0;
    clk_b      = 1'b0;
    edge_index = 0;
    clk_b_run  = 1'b1;
    forever begin
      #5;
      edge_index++;
      clk           = 1'b1;
      clk_rise_time = $time;
      if (clk_b_run) begin
        clk_b = (edge_index % 2 == 0);
        if (clk_b) clk_b_rise_time = $time;
        else clk_b_fall_time = $time;
      end
      #5;
      clk           = 1'b0;
      clk_fall_time = $time;
    end
  end

  // Gated clock edges and glitches
  int a_edges[$];
  int b_edges[$];

  always @(posedge part_clk_a) begin
    a_edges.push_back(edge_index);
    if ($time != clk_rise_time) fail("part_clk_a rises away from a clk edge");
  end

  always @(negedge part_clk_a) begin
    if ($time > 0 && $time != clk_fall_time && rst_n) fail("part_clk_a pulse cut");
  end

  always @(posedge part_clk_b) begin
    b_edges.push_back(edge_index);
    if ($time != clk_b_rise_time) fail("part_clk_b rises away from a clk_b edge");
    if (edge_index % 2 != 0) fail("part_clk_b edge is not a B edge");
  end

  always @(negedge part_clk_b) begin
    if ($time > 0 && $time != clk_b_fall_time && clk_b_run) fail("part_clk_b pulse cut");
  end

  // The gate latches only move while their clock is low
  always @(u_dut.u_gate_a.clk_gate_enable_latched) begin
    if ($time > 0 && clk) fail("gate A enable moved while clk high");
  end

  always @(u_dut.u_gate_b.clk_gate_enable_latched) begin
    if ($time > 0 && clk_b) fail("gate B enable moved while clk_b high");
  end

  // Test-point mode model
  // Functional from reset and from the edge that sees a handback request on,
  // test control once a takeover request has seen both partition clocks
  // without an edge for four clk cycles, and off for good in the safe state.
  // tp_mode may be high only under test control, must be high at every pulse
  // under test control, and must be high once a takeover has been answered.
  typedef enum int {
    TP_FUNCTIONAL,
    TP_WAIT,
    TP_TEST,
    TP_SAFE
  } tp_model_e;

  localparam int TP_OFF_CYCLES = 4;

  tp_model_e tp_model;
  int        tp_last_a;
  int        tp_last_b;
  bit        tp_seen_takeover;
  bit        tp_seen_handback;
  bit        tp_seen_force;
  bit        tp_mode_before;
  bit        tp_in_reset;
  int        tp_test_pulses;

  always @(posedge part_clk_a) tp_last_a = edge_index;
  always @(posedge part_clk_b) tp_last_b = edge_index;

  always @(posedge clk) begin
    tp_seen_takeover = isol.takeover;
    tp_seen_handback = isol.handback;
    tp_seen_force    = guard.force_safe;
    tp_mode_before   = tp_mode;
    tp_in_reset      = !rst_n;
  end

  always @(negedge clk) begin
    // The drivers move rst_n at this edge too, so the reset is checked once a
    // clk edge has seen it
    if (!rst_n) begin
      tp_model = TP_FUNCTIONAL;
      if (tp_in_reset && tp_mode !== 1'b0) fail("tp_mode high in reset");
    end else begin
      if (tp_model != TP_SAFE) begin
        if (tp_seen_force) tp_model = TP_SAFE;
        else if (tp_seen_handback) tp_model = TP_FUNCTIONAL;
        else if (tp_model == TP_FUNCTIONAL && tp_seen_takeover) tp_model = TP_WAIT;
      end
      if (tp_model == TP_WAIT && edge_index - tp_last_a >= TP_OFF_CYCLES
          && edge_index - tp_last_b >= TP_OFF_CYCLES)
        tp_model = TP_TEST;

      if (tp_mode && tp_model != TP_TEST)
        fail($sformatf("tp_mode high in model state %s", tp_model.name()));
      if (tp_model == TP_TEST && (tp_last_a == edge_index || tp_last_b == edge_index)) begin
        tp_test_pulses++;
        if (!tp_mode_before) fail("test pulse with tp_mode low");
      end
    end
  end

  // Spec pulse placement, offsets after the last shift edge s
  function automatic void spec_train(input cap_cfg_t c, input int k, output logic [31:0] a_mask,
                                     output logic [31:0] b_mask);
    int t0, a_start, b_start;
    a_mask = '0;
    b_mask = '0;
    t0     = k + 1;
    if (c.b_first) begin
      if (t0 % 2 != 0) t0++;
      b_start = t0;
      a_start = t0 + int'(c.stagger);
    end else begin
      a_start = t0;
      b_start = t0 + int'(c.stagger);
      if (b_start % 2 != 0) b_start++;
    end
    for (int j = 0; j <= int'(c.pulses_a_m1); j++) a_mask[a_start+j] = 1'b1;
    for (int j = 0; j <= int'(c.pulses_b_m1); j++) b_mask[b_start+2*j] = 1'b1;
  endfunction

  function automatic logic [31:0] observed(ref int edges[$], input int s);
    logic [31:0] m;
    m = '0;
    foreach (edges[n]) if (edges[n] > s && edges[n] < s + 32) m[edges[n]-s] = 1'b1;
    return m;
  endfunction

  // Drivers, called at a falling clk edge; what they set is seen by the
  // cycle that ends at edge_index + 1
  task automatic to_edge(input int n);
    while (edge_index < n) @(negedge clk);
  endtask

  task automatic idle(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic shift_at(input int e);
    to_edge(e - 2);
    seq.shift = 1'b1;
    @(negedge clk);
    seq.shift = 1'b0;
  endtask

  task automatic capture_at(input int s, input int k, input cap_cfg_t c);
    to_edge(s + k - 2);
    seq.capture     = 1'b1;
    seq.capture_cfg = c;
    @(negedge clk);
    seq.capture = 1'b0;
  endtask

  function automatic int next_b(input int n);
    return (n % 2 == 0) ? n : n + 1;
  endfunction

  task automatic take_over();
    int last_a, last_b, n;
    isol.takeover = 1'b1;
    n             = 0;
    while (!occ_isol.test_clocks && n < 200) begin
      @(negedge clk);
      n++;
    end
    isol.takeover = 1'b0;
    if (!occ_isol.test_clocks) fail("takeover not answered");
    last_a = a_edges.size() > 0 ? a_edges[$] : 0;
    last_b = b_edges.size() > 0 ? b_edges[$] : 0;
    if (edge_index + 1 - last_a < HANDOVER_GAP || edge_index + 1 - last_b < HANDOVER_GAP)
      fail("test clocks reported too soon after the last functional edge");
    if (!occ_seq.test_clocks) fail("occ_seq test_clocks low");
    if (!tp_mode) fail("tp_mode low after the takeover");
  endtask

  task automatic hand_back();
    int last_a, last_b, n;
    last_a = a_edges.size() > 0 ? a_edges[$] : 0;
    last_b = b_edges.size() > 0 ? b_edges[$] : 0;
    a_edges.delete();
    b_edges.delete();
    isol.handback = 1'b1;
    n             = 0;
    while (!occ_isol.functional_clocks && n < 200) begin
      @(negedge clk);
      n++;
    end
    isol.handback = 1'b0;
    idle(4);
    if (!occ_isol.functional_clocks) fail("handback not answered");
    if (tp_mode) fail("tp_mode high after the handback");
    if (a_edges.size() == 0 || b_edges.size() == 0) fail("clocks did not return");
    else if (a_edges[0] - last_a < HANDOVER_GAP || b_edges[0] - last_b < HANDOVER_GAP)
      fail($sformatf("handback gap A %0d B %0d", a_edges[0] - last_a, b_edges[0] - last_b));
  endtask

  // One capture window after a last shift at s, checked against the spec
  task automatic capture_window(input int k, input cap_cfg_t c);
    int s;
    logic [31:0] a_exp, b_exp, a_got, b_got;
    s = next_b(edge_index + 4);
    shift_at(s);
    capture_at(s, k, c);
    a_edges.delete();
    b_edges.delete();
    to_edge(s + 24);
    spec_train(c, k, a_exp, b_exp);
    a_got = observed(a_edges, s);
    b_got = observed(b_edges, s);
    if (a_got != a_exp || b_got != b_exp)
      fail($sformatf("K=%0d cfg %p: A %b exp %b, B %b exp %b", k, c, a_got, a_exp, b_got, b_exp));
  endtask

  // Phase error held for a whole window
  task automatic expect_phase_error(input int cycles);
    idle(8);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      if (!occ_guard.phase_error) fail("phase error not held");
    end
  endtask

  task automatic expect_phase_clear(input int cycles);
    idle(12);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      if (occ_guard.phase_error) fail("phase error while the toggle runs");
    end
  endtask

  // Cycle watchdog
  initial begin
    for (int n = 0; n < WATCHDOG_CYCLES; n++) @(posedge clk);
    $display("tb_occ: watchdog expired");
    $fatal(1, "FAIL");
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors         = 0;
    tp_test_pulses = 0;
    tp_last_a      = 0;
    tp_last_b      = 0;
    seq            = '0;
    isol           = '0;
    guard          = '0;
    rst_n          = 1'b0;
    rst_b_n        = 1'b0;
    idle(3);

    // Power-up with the toggle held in reset: clocks run, no phase error
    rst_n = 1'b1;
    a_edges.delete();
    b_edges.delete();
    for (int n = 0; n < 40; n++) begin
      @(negedge clk);
      if (occ_guard.phase_error) fail("phase error before the toggle was seen");
    end
    if (a_edges.size() < 38 || b_edges.size() < 19) fail("functional clocks not running");
    if (!occ_isol.functional_clocks) fail("not functional after reset");
    rst_b_n = 1'b1;
    expect_phase_clear(30);

    // Takeover, then shifts on B edges
    take_over();
    seq.run = 1'b1;
    a_edges.delete();
    b_edges.delete();
    idle(10);
    if (a_edges.size() != 0 || b_edges.size() != 0) fail("pulses in test mode without a request");
    for (int n = 0; n < 20; n++) begin
      int e;
      e = next_b(edge_index + 3 + 2 * ($urandom % 3));
      a_edges.delete();
      b_edges.delete();
      shift_at(e);
      idle(3);
      if (a_edges.size() != 1 || b_edges.size() != 1 || a_edges[0] != e || b_edges[0] != e)
        fail($sformatf("shift at %0d gave %p and %p", e, a_edges, b_edges));
    end

    // A shift strobe that would land between B edges is dropped
    a_edges.delete();
    b_edges.delete();
    shift_at(next_b(edge_index + 4) + 1);
    idle(3);
    if (a_edges.size() != 0 || b_edges.size() != 0) fail("shift off a B edge");

    // Every legal capture setting for both scan-enable depths
    for (int k = 2; k <= 3; k++) begin
      for (int v = 0; v < 256; v++) begin
        cap_cfg_t c;
        c = cap_cfg_t'(8'(v));
        if (c.stagger != 3'd7) capture_window(k, c);
      end
    end

    // Stop in mid-train
    for (int n = 0; n < 40; n++) begin
      int s, stop_edge;
      cap_cfg_t c;
      logic [31:0] a_exp, b_exp, a_got, b_got;
      c = cap_cfg_t'(8'($urandom % 256));
      if (c.stagger == 3'd7) c.stagger = 3'd6;
      s = next_b(edge_index + 4);
      shift_at(s);
      capture_at(s, 2, c);
      a_edges.delete();
      b_edges.delete();
      stop_edge = s + 3 + ($urandom % 12);
      to_edge(stop_edge - 1);
      seq.stop = 1'b1;
      @(negedge clk);
      seq.stop = 1'b0;
      to_edge(s + 24);
      spec_train(c, 2, a_exp, b_exp);
      a_got = observed(a_edges, s);
      b_got = observed(b_edges, s);
      for (int t = 0; t < 32; t++) begin
        if (s + t <= stop_edge && (a_got[t] != a_exp[t] || b_got[t] != b_exp[t]))
          fail("train before the stop differs from the spec");
        if (s + t > stop_edge && (a_got[t] || b_got[t])) fail("pulse after the stop");
      end
      if (occ_seq.capture_busy) fail("busy after the stop");
    end

    // Handback right after a shift, then takeover again
    shift_at(next_b(edge_index + 4));
    idle(1);
    hand_back();
    take_over();

    // Reset of the toggle alone, and a stopped clk_b
    rst_b_n = 1'b0;
    expect_phase_error(30);
    rst_b_n = 1'b1;
    expect_phase_clear(30);
    clk_b_run = 1'b0;
    clk_b     = 1'b0;
    expect_phase_error(30);
    to_edge(next_b(edge_index + 2) + 1);
    clk_b_run = 1'b1;
    expect_phase_clear(30);

    // Random traffic with stops
    for (int n = 0; n < 300; n++) begin
      int choice;
      choice = $urandom % 4;
      if (choice == 0) shift_at(next_b(edge_index + 3));
      else if (choice == 1) begin
        cap_cfg_t c;
        c = cap_cfg_t'(8'($urandom % 256));
        if (c.stagger == 3'd7) c.stagger = 3'd1;
        capture_window(2 + ($urandom % 2), c);
      end else if (choice == 2) begin
        seq.capture     = 1'b1;
        seq.capture_cfg = cap_cfg_t'(8'($urandom % 256) & 8'hDF);
        @(negedge clk);
        seq.capture = 1'b0;
        idle($urandom % 10);
        seq.stop = 1'b1;
        @(negedge clk);
        seq.stop = 1'b0;
        idle(20);
      end else idle($urandom % 8);
    end

    // Controller reset in mid-train: clocks run at once
    begin
      int s;
      s = next_b(edge_index + 4);
      shift_at(s);
      capture_at(s, 2, cap_cfg_t'(8'h0F));
      to_edge(s + 5);
      rst_n = 1'b0;
      a_edges.delete();
      b_edges.delete();
      idle(4);
      if (a_edges.size() < 4 || b_edges.size() < 2) fail("clocks not functional in reset");
      if (!occ_isol.functional_clocks) fail("not functional in reset");
      rst_n = 1'b1;
      seq   = '0;
      take_over();
      seq.run = 1'b1;
    end

    // Controller resets released at either phase of clk_b must relock on the
    // true phase, never on the value the toggle synchronizer came out of reset
    for (int n = 0; n < 12; n++) begin
      idle($urandom % 7);
      seq.run = 1'b0;
      rst_n   = 1'b0;
      idle(1 + ($urandom % 3));
      rst_n = 1'b1;
      take_over();
      seq.run = 1'b1;
      for (int m = 0; m < 4; m++) begin
        int e;
        e = next_b(edge_index + 3);
        a_edges.delete();
        b_edges.delete();
        shift_at(e);
        idle(3);
        if (a_edges.size() != 1 || b_edges.size() != 1 || a_edges[0] != e || b_edges[0] != e)
          fail("shift after a controller reset misplaced");
        if (occ_guard.phase_error) fail("phase error after a controller reset");
      end
    end

    // A takeover with no clk_b toggle since reset waits and reports the phase
    seq.run   = 1'b0;
    clk_b_run = 1'b0;
    clk_b     = 1'b0;
    rst_n     = 1'b0;
    idle(2);
    rst_n         = 1'b1;
    isol.takeover = 1'b1;
    idle(12);
    for (int n = 0; n < 30; n++) begin
      @(negedge clk);
      if (occ_isol.test_clocks) fail("test clocks without a clk_b phase");
      if (!occ_guard.phase_error) fail("no phase error on a takeover without clk_b");
    end
    to_edge(next_b(edge_index + 2) + 1);
    clk_b_run     = 1'b1;
    isol.takeover = 1'b0;
    take_over();
    expect_phase_clear(20);
    seq.run = 1'b1;

    // Forced safe state closes both gates until reset
    begin
      int s;
      s = next_b(edge_index + 4);
      shift_at(s);
      capture_at(s, 2, cap_cfg_t'(8'hFF & 8'hDF));
      to_edge(s + 4);
      guard.force_safe = 1'b1;
      @(negedge clk);
      a_edges.delete();
      b_edges.delete();
      idle(1);
      isol.handback = 1'b1;
      idle(30);
      if (a_edges.size() > 1 || b_edges.size() > 1) fail("pulses under force_safe");
      if (occ_isol.functional_clocks || occ_isol.test_clocks) fail("clock state under force_safe");
      isol.handback    = 1'b0;
      rst_n            = 1'b0;
      guard.force_safe = 1'b0;
      idle(2);
      rst_n = 1'b1;
      idle(4);
    end

    $display("tb_occ: %0d test pulses checked against tp_mode", tp_test_pulses);
    if (tp_test_pulses == 0) fail("no test pulse seen under tp_mode");
    if (errors != 0) begin
      $display("tb_occ: %0d errors", errors);
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
