// Low-toggle group selector
//
// An 8-bit selector steps once per pattern and picks which 64-chain groups a
// pattern holds: the record's share n of consecutive groups, starting at the
// group named by the selector's low three bits. The selector restarts from
// its interval seed at every interval's first window, so a retry and a
// diagnostic re-run see the same selection as the first attempt.
module uvl_seq_toggle
  import uvl_pkg::*;
#(
    parameter int unsigned TOGGLE_SHARE_W = 3
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        toggle_window_start,
    input  logic                        toggle_interval_start,
    input  logic                        toggle_enable,
    input  logic [      INTERVAL_W-1:0] toggle_interval,
    input  logic [  TOGGLE_SHARE_W-1:0] toggle_share_new,
    output logic [NUM_CHAIN_GROUPS-1:0] toggle_selection
);

  logic [        TOGGLE_W-1:0] selector_q;
  logic [  TOGGLE_SHARE_W-1:0] share_q;
  logic [NUM_CHAIN_GROUPS-1:0] selection_q;
  logic [        TOGGLE_W-1:0] selector_next;
  logic [  TOGGLE_SHARE_W-1:0] share_next;
  logic [NUM_CHAIN_GROUPS-1:0] selection_next;

  // Selector of the window being decided
  always_comb begin
    if (toggle_interval_start) begin
      selector_next = TOGGLE_SEED_BASE | TOGGLE_W'(toggle_interval);
      share_next    = toggle_share_new;
    end else begin
      selector_next = {selector_q[TOGGLE_W-2:0], 1'b0} ^ (selector_q[TOGGLE_W-1] ? TOGGLE_POLY : '0);
      share_next = share_q;
    end
  end

  // Held groups, n consecutive groups from the selector's start group
  always_comb begin
    logic [NUM_CHAIN_GROUPS-1:0] run;
    logic [         GROUP_W-1:0] start;
    run            = NUM_CHAIN_GROUPS'((1 << share_next) - 1);
    start          = selector_next[GROUP_W-1:0];
    selection_next = (run << start) | (run >> (NUM_CHAIN_GROUPS - 32'(start)));
    if (!toggle_enable) begin
      selection_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      selector_q  <= '0;
      share_q     <= '0;
      selection_q <= '0;
    end else if (toggle_window_start) begin
      selector_q  <= selector_next;
      share_q     <= share_next;
      selection_q <= selection_next;
    end
  end

  assign toggle_selection = selection_q;

endmodule
