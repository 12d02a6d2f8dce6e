// Integrated clock gate
module uvl_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gated_clk
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_enable),
      .GCLK(gated_clk)
  );
`else
  logic clk_gate_enable_latched;

  // Enable latch, open while clk is low
  always_latch begin
    if (!clk) begin
      clk_gate_enable_latched = enable | test_enable;
    end
  end

  assign gated_clk = clk & clk_gate_enable_latched;
`endif

endmodule
