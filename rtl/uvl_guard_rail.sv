// One rail of the dual-rail error
//
// Each rail loads the new causes, its own copy of the check flops, its own
// compare fail and the abort into its own flops and reduces them into its own
// error flop. The clear wins over the reduction, because the held causes were
// logged before it, but it loads the error from the causes of its own cycle,
// as the log loads CAUSE, so a check that stays set never lets the pair dip.
// Each rail filters LOG_CLEAR itself and takes a stuck clear as a cause. Rail
// B keeps every flop complemented and reduces with an AND of the complements,
// so it shares no gate with rail A, and the module keeps its own hierarchy so
// that synthesis never merges the two rails.
(* keep_hierarchy *)
module uvl_guard_rail
  import uvl_pkg::*;
#(
    parameter bit INVERTED = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic [CAUSE_W-1:0] log_rail_cause,
    // This rail's own check flops, complemented in rail B
    input logic [CAUSE_W-1:0] check_rail_cause,
    input logic               log_rail_abort,
    input logic               log_rail_compare_fail,
    input logic               log_rail_clear,

    output logic rail_error_q
);

  // The mismatch bit is carried by the compare rail instead
  localparam logic [CAUSE_W-1:0] CAUSE_RAIL_MASK = ~(CAUSE_W'(1) << CAUSE_MISMATCH);

  logic [CAUSE_W-1:0] rail_cause_d;
  logic [CAUSE_W-1:0] rail_cause_q;
  logic               rail_cause_now;
  logic               rail_abort_q;
  logic               rail_compare_fail_q;
  logic               rail_reduced;
  logic               rail_clear;
  logic               rail_clear_stuck_q;

  uvl_guard_clear #(
      .INVERTED(INVERTED)
  ) u_clear (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear_request(log_rail_clear),
      .clear_accept (rail_clear),
      .clear_stuck_q(rail_clear_stuck_q)
  );

  if (!INVERTED) begin : g_true

    // Cause flops
    assign rail_cause_d   = (log_rail_cause | check_rail_cause) & CAUSE_RAIL_MASK;
    assign rail_cause_now = |rail_cause_d;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rail_cause_q        <= '0;
        rail_abort_q        <= 1'b0;
        rail_compare_fail_q <= 1'b0;
      end else begin
        rail_cause_q        <= rail_cause_d;
        rail_abort_q        <= log_rail_abort;
        rail_compare_fail_q <= log_rail_compare_fail;
      end
    end

    // Reduction
    assign rail_reduced = (|rail_cause_q) | rail_abort_q | rail_compare_fail_q | rail_clear_stuck_q;

    // Error flop, high for an error
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rail_error_q <= 1'b0;
      end else if (rail_clear) begin
        rail_error_q <= rail_cause_now;
      end else if (rail_reduced) begin
        rail_error_q <= 1'b1;
      end
    end

  end else begin : g_inverted

    // Complemented cause flops, rail_cause_now low for a cause
    assign rail_cause_d = ~(log_rail_cause & CAUSE_RAIL_MASK)
                        & (check_rail_cause | ~CAUSE_RAIL_MASK);
    assign rail_cause_now = &rail_cause_d;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rail_cause_q        <= '1;
        rail_abort_q        <= 1'b1;
        rail_compare_fail_q <= 1'b1;
      end else begin
        rail_cause_q        <= rail_cause_d;
        rail_abort_q        <= ~log_rail_abort;
        rail_compare_fail_q <= ~log_rail_compare_fail;
      end
    end

    // Reduction, low for any cause
    assign rail_reduced = (&rail_cause_q) & rail_abort_q & rail_compare_fail_q
                        & !rail_clear_stuck_q;

    // Error flop, low for an error
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rail_error_q <= 1'b1;
      end else if (rail_clear) begin
        rail_error_q <= rail_cause_now;
      end else if (!rail_reduced) begin
        rail_error_q <= 1'b0;
      end
    end

  end

endmodule
