// Sequencer unit test, one environment per scan-enable depth
// TestCase keeps one case of the program (base, topup_shapes, topup_wait,
// topup_retry, topup_droop, topup_flush, topup_mfg), or every case when empty
module tb_seq #(
    parameter string TestCase = ""
);

  bind uvl_seq uvl_cover_seq u_cover_seq (.*);
  bind uvl_occ uvl_cover_occ u_cover_occ (.*);
  bind uvl_seq uvl_seq_check #(.SCAN_EN_PART_STAGES(SCAN_EN_PART_STAGES)) u_seq_check (.*);
  bind uvl_occ uvl_occ_check u_occ_check (.*);

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  logic clk;
  logic clk_b;
  int   edge_index;
  int   seed;
  logic done_k2;
  logic done_k3;
  logic done_occ;
  int   errors_k2;
  int   errors_k3;
  int   errors_occ;

  // clk_b rises at every even clk edge
  initial begin
    clk        = 1'b0;
    clk_b      = 1'b0;
    edge_index = 0;
    forever begin
      #5;
      edge_index++;
      clk   = 1'b1;
      clk_b = (edge_index % 2 == 0);
      #5;
      clk = 1'b0;
    end
  end

  initial begin
    if (!(TestCase inside {"", "base", "topup_shapes", "topup_wait", "topup_retry", "topup_droop",
                           "topup_flush", "topup_mfg"})) begin
      $display("FAIL: no case %s", TestCase);
      $fatal(1);
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_seq: seed %0d", seed);
  end

  seq_env #(
      .PART_STAGES(1),
      .TestCase   (TestCase)
  ) u_env_k2 (
      .clk   (clk),
      .clk_b (clk_b),
      .seed  (seed),
      .done  (done_k2),
      .errors(errors_k2)
  );

  seq_env #(
      .PART_STAGES(2),
      .TestCase   (TestCase)
  ) u_env_k3 (
      .clk   (clk),
      .clk_b (clk_b),
      .seed  (seed),
      .done  (done_k3),
      .errors(errors_k3)
  );

  // Same program with the real clock controller in place of its model
  seq_env #(
      .PART_STAGES(1),
      .REAL_OCC   (1'b1),
      .TestCase   (TestCase)
  ) u_env_occ (
      .clk   (clk),
      .clk_b (clk_b),
      .seed  (seed),
      .done  (done_occ),
      .errors(errors_occ)
  );

  // Cycle watchdog
  initial begin
    for (int n = 0; n < WATCHDOG_CYCLES; n++) begin
      @(posedge clk);
      if (done_k2 === 1'b1 && done_k3 === 1'b1 && done_occ === 1'b1) break;
    end
    if (!(done_k2 === 1'b1 && done_k3 === 1'b1 && done_occ === 1'b1)) begin
      $display("tb_seq: watchdog expired");
      $fatal(1, "FAIL");
    end
    if (errors_k2 != 0 || errors_k3 != 0 || errors_occ != 0) begin
      $display("tb_seq: %0d errors", errors_k2 + errors_k3 + errors_occ);
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
