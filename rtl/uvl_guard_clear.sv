// LOG_CLEAR filter of one part of the log
//
// The register file issues LOG_CLEAR as a one-cycle command, and an APB clear,
// a TAP clear served in the next cycle and another APB clear make at most
// three consecutive cycles. A request that lasts a fourth cycle can only be a
// stuck command, so we refuse it and every later clear until rst_n, and
// report it. Each part of the log that a clear can empty has its own filter.
// The filters of rail B and of the second copy keep their flops complemented,
// so that a flattened netlist cannot merge them with those of the log.
module uvl_guard_clear
  import uvl_pkg::*;
#(
    parameter bit INVERTED = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic clear_request,
    output logic clear_accept,
    output logic clear_stuck_q
);

  localparam int unsigned CLEAR_RUN_W = $clog2(GUARD_CLEAR_RUN_MAX + 1);
  localparam logic [CLEAR_RUN_W-1:0] CLEAR_RUN_LAST = CLEAR_RUN_W'(GUARD_CLEAR_RUN_MAX);

  logic clear_run_full;

  if (!INVERTED) begin : g_true

    logic [CLEAR_RUN_W-1:0] clear_run_q;

    assign clear_run_full = clear_run_q == CLEAR_RUN_LAST;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clear_run_q <= '0;
      end else if (!clear_request) begin
        clear_run_q <= '0;
      end else if (!clear_run_full) begin
        clear_run_q <= clear_run_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clear_stuck_q <= 1'b0;
      end else if (clear_request && clear_run_full) begin
        clear_stuck_q <= 1'b1;
      end
    end

  end else begin : g_inverted

    logic [CLEAR_RUN_W-1:0] clear_run_inv_q;
    logic                   clear_stuck_inv_q;

    assign clear_run_full = clear_run_inv_q == ~CLEAR_RUN_LAST;
    assign clear_stuck_q  = !clear_stuck_inv_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clear_run_inv_q <= '1;
      end else if (!clear_request) begin
        clear_run_inv_q <= '1;
      end else if (!clear_run_full) begin
        clear_run_inv_q <= clear_run_inv_q - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clear_stuck_inv_q <= 1'b1;
      end else if (clear_request && clear_run_full) begin
        clear_stuck_inv_q <= 1'b0;
      end
    end

  end

  assign clear_accept = clear_request & !clear_run_full & !clear_stuck_q;

endmodule
