// Multi-bit flop synchronizer
module uvl_sync #(
    parameter int unsigned             WIDTH       = 1,
    parameter int unsigned             STAGES      = 2,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] async_in,
    output logic [WIDTH-1:0] sync_out
);

  // Each bit is synchronized on its own, so a multi-bit input must be a set
  // of independent levels or a Gray-coded value.
  logic [STAGES-1:0][WIDTH-1:0] sync_stage_q;

  if (STAGES < 2) begin : g_stages_check
    $error("uvl_sync needs at least two stages");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      sync_stage_q <= {sync_stage_q[STAGES-2:0], async_in};
    end
  end

  assign sync_out = sync_stage_q[STAGES-1];

endmodule
