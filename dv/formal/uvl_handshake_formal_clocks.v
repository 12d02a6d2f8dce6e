// Global-time clock source for the handshake proof
module uvl_handshake_formal_clocks (
    input wire tck_toggle
);

  // clk toggles at every step. tck toggles when the solver chooses but holds
  // each level for at least four steps, so clk runs at least four times as
  // fast as tck (the specification has eight), at any phase.
  reg       tck_q;
  reg [1:0] hold_q;
  reg       clk_q = 1'b0;
  reg       init_q = 1'b1;

  always @($global_clock) begin
    clk_q  <= !clk_q;
    init_q <= 1'b0;
    if (tck_toggle && hold_q == 2'd3) begin
      tck_q  <= !tck_q;
      hold_q <= 2'd0;
    end else if (hold_q != 2'd3) begin
      hold_q <= hold_q + 2'd1;
    end
  end

  uvl_handshake_formal u_formal (
      .clk (clk_q),
      .tck (tck_q),
      .init(init_q)
  );

endmodule
