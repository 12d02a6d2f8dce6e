// Synthesized uvl_top from an unknown start: every flop and latch of the
// netlist begins at X, the resets are X for the first half cycle, the other
// inputs are idle, and the three resets are then held for a few cycles and
// released. From the release on, the control outputs must
// never be X or Z at either clk edge.
`timescale 1ps / 1ps
module tb_uvl_netlist_x;
  localparam int unsigned ClkHalfPeriod = 1562;
  localparam int unsigned TckHalfPeriod = 12_500;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 400;
  localparam int unsigned NumQports = 2;

  // Clocks
  // clk_b toggles at every clk rising edge, in the same time step.
  logic clk = 1'b0;
  logic clk_b = 1'b0;
  logic tck = 1'b0;

  always #(ClkHalfPeriod) clk = ~clk;
  always #(2 * ClkHalfPeriod) clk_b = ~clk_b;
  always #(TckHalfPeriod) tck = ~tck;

  // Idle inputs
  logic                 rst_n = 1'bx;
  logic                 rst_b_n = 1'bx;
  logic                 trst_n = 1'bx;
  logic [NumQports-1:0] q_acceptn = '1;
  logic [NumQports-1:0] q_deny = '0;
  logic [NumQports-1:0] q_active = '1;

  // Control outputs
  logic                 clamp_en;
  logic [NumQports-1:0] q_reqn;
  logic                 scan_en;
  logic                 rh_req;
  logic                 safe_err_p;
  logic                 safe_err_n;
  logic                 part_clk_a;
  logic                 part_clk_b;
  logic [         15:0] tp_en;
  logic                 tp_mode;
  logic                 tap_tdo_en;
  logic                 apb_pready;

  uvl_top u_dut (
      .clk        (clk),
      .clk_b      (clk_b),
      .tck        (tck),
      .rst_n      (rst_n),
      .rst_b_n    (rst_b_n),
      .trst_n     (trst_n),
      .apb_paddr  ('0),
      .apb_psel   (1'b0),
      .apb_penable(1'b0),
      .apb_pwrite (1'b0),
      .apb_pwdata ('0),
      .apb_pstrb  ('0),
      .apb_pprot  ('0),
      .apb_prdata (),
      .apb_pready (apb_pready),
      .apb_pslverr(),
      .tap_tms    (1'b1),
      .tap_tdi    (1'b0),
      .tap_tdo    (),
      .tap_tdo_en (tap_tdo_en),
      .tester_si  ('0),
      .tester_so  (),
      .chain_si   (),
      .chain_so   ('0),
      .scan_en    (scan_en),
      .part_clk_a (part_clk_a),
      .part_clk_b (part_clk_b),
      .tp_en      (tp_en),
      .tp_mode    (tp_mode),
      .q_reqn     (q_reqn),
      .q_acceptn  (q_acceptn),
      .q_deny     (q_deny),
      .q_active   (q_active),
      .clamp_en   (clamp_en),
      .rh_req     (rh_req),
      .rh_ack     (1'b0),
      .droop_warn (1'b0),
      .otp_req    (),
      .otp_addr   (),
      .otp_rvalid (1'b0),
      .otp_rdata  ('0),
      .otp_rcheck ('0),
      .otp_rerror (1'b0),
      .safe_err_p (safe_err_p),
      .safe_err_n (safe_err_n)
  );

  // Checks
  int unsigned error_count = 0;
  int unsigned sample_count = 0;
  bit          checking = 1'b0;

  task automatic check_known(input string name, input logic [15:0] value, input int unsigned width);
    for (int unsigned bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
        error_count++;
        if (error_count <= 20) begin
          $display("ERROR at %0t: %s[%0d] is %b", $time, name, bit_index, value[bit_index]);
        end
      end
    end
  endtask

  task automatic check_outputs();
    check_known("clamp_en", clamp_en, 1);
    check_known("q_reqn", q_reqn, NumQports);
    check_known("scan_en", scan_en, 1);
    check_known("rh_req", rh_req, 1);
    check_known("safe_err_p", safe_err_p, 1);
    check_known("safe_err_n", safe_err_n, 1);
    check_known("part_clk_a", part_clk_a, 1);
    check_known("part_clk_b", part_clk_b, 1);
    check_known("tp_en", tp_en, 16);
    check_known("tp_mode", tp_mode, 1);
    check_known("tap_tdo_en", tap_tdo_en, 1);
    check_known("apb_pready", apb_pready, 1);
    sample_count++;
  endtask

  // Outputs settle within the time step of an edge, so we sample a quarter
  // period after each clk edge.
  always @(clk) begin
    if (checking) begin
      #(ClkHalfPeriod / 2);
      check_outputs();
    end
  end

  // Start state, for the log only
  initial begin
    #(ClkHalfPeriod - 1);
    $display("at start: clamp_en %b q_reqn %b scan_en %b rh_req %b safe_err %b%b part_clk %b%b",
             clamp_en, q_reqn, scan_en, rh_req, safe_err_p, safe_err_n, part_clk_a, part_clk_b);
  end

  // Reset and release
  initial begin
    #(ClkHalfPeriod);
    rst_n   = 1'b0;
    rst_b_n = 1'b0;
    trst_n  = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #(ClkHalfPeriod / 2);
    rst_b_n  = 1'b1;
    trst_n   = 1'b1;
    rst_n    = 1'b1;
    checking = 1'b1;
    repeat (CheckCycles) @(posedge clk);
    checking = 1'b0;
    #(ClkHalfPeriod);

    if (sample_count < 2 * CheckCycles - 2) begin
      $display("ERROR: only %0d samples taken", sample_count);
      error_count++;
    end
    $display("%0d samples of the control outputs after reset, %0d unknown", sample_count,
             error_count);
    if (error_count == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end
endmodule
