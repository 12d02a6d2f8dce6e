// Global-time clock source for the two-clock proofs
module uvl_formal_clocks;

  // clk toggles at every step, clk_b rises with every second clk rise from
  // either phase, and init is high in the first step only
  reg  [1:0] phase_q;
  reg        init_q = 1'b1;
  wire       clk = phase_q[0];
  wire       clk_b = ~(phase_q[1] ^ phase_q[0]);

  always @($global_clock) begin
    phase_q <= phase_q + 2'd1;
    init_q  <= 1'b0;
  end

  `FORMAL_WRAPPER u_formal (
      .clk  (clk),
      .clk_b(clk_b),
      .init (init_q)
  );

endmodule
