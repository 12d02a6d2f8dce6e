// Reset synchronizer, asynchronous assert and synchronous release
module uvl_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic async_rst_n,
    output logic sync_rst_n
);

  logic [STAGES-1:0] reset_stage_q;

  if (STAGES < 2) begin : g_stages_check
    $error("uvl_reset_sync needs at least two stages");
  end

  always_ff @(posedge clk or negedge async_rst_n) begin
    if (!async_rst_n) begin
      reset_stage_q <= '0;
    end else begin
      reset_stage_q <= {reset_stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign sync_rst_n = reset_stage_q[STAGES-1];

endmodule
