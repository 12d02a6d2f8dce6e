// Handshake protocol checks
module uvl_handshake_check #(
    parameter int unsigned REQ_WIDTH = 1,
    parameter int unsigned RSP_WIDTH = 1
) (
    input logic                 tck,
    input logic                 trst_n,
    input logic                 tck_req_valid,
    input logic                 tck_req_accept,
    input logic [REQ_WIDTH-1:0] tck_req_data,
    input logic                 tck_rsp_stale_q,
    input logic [RSP_WIDTH-1:0] tck_rsp_data_q,
    input logic                 clk_rsp_load,
    input logic                 tck_busy,
    input logic                 tck_rsp_valid,
    input logic                 tck_clk_req_level_q,
    input logic [REQ_WIDTH-1:0] tck_clk_req_data_q,
    input logic                 clk_tck_ack_level_sync,
    input logic                 clk,
    input logic                 rst_n,
    input logic                 clk_req_valid,
    input logic [REQ_WIDTH-1:0] clk_req_data,
    input logic                 clk_rsp_valid,
    input logic [RSP_WIDTH-1:0] clk_rsp_data,
    input logic                 clk_exec_q,
    input logic                 clk_tck_req_level_sync,
    input logic                 clk_tck_ack_level_q,
    input logic [RSP_WIDTH-1:0] clk_tck_rsp_data_q,
    input logic                 clk_tck_rsp_stale_q,
    input logic                 clk_tck_rsp_stale_sync,
    input logic                 tck_ack_seen
);

  // tck side, on the falling edge
  a_req_only_when_idle :
  assert property (@(negedge tck) disable iff (!trst_n) tck_req_valid |-> !tck_busy);

  a_req_data_stable :
  assert property (@(negedge tck) disable iff (!trst_n) tck_clk_req_level_q && $past(
      tck_clk_req_level_q
  ) |-> $stable(
      tck_clk_req_data_q
  ));

  a_busy_while_req :
  assert property (@(negedge tck) disable iff (!trst_n) tck_clk_req_level_q |-> tck_busy);

  a_req_rises_after_ack_low :
  assert property (@(negedge tck) disable iff (!trst_n) $rose(
      tck_clk_req_level_q
  ) |-> !$past(
      clk_tck_ack_level_sync
  ));

  // The stale flag that the tck side takes is the synchronized one
  a_stale_from_sync :
  assert property (@(negedge tck) disable iff (!trst_n) tck_rsp_valid |-> tck_rsp_stale_q == $past(
      clk_tck_rsp_stale_sync
  ));

  a_rsp_single_pulse :
  assert property (@(negedge tck) disable iff (!trst_n) tck_rsp_valid |=> !tck_rsp_valid);

  // The answer word that the tck side takes is the one that stood when its
  // first synchronizer stage saw the acknowledge, so no bit of it moved while
  // the acknowledge crossed, whatever rst_n did meanwhile.
  logic                 ack_first_q;
  logic [RSP_WIDTH-1:0] answer_at_ack_q;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ack_first_q <= 1'b0;
    end else begin
      ack_first_q <= clk_tck_ack_level_q;
    end
  end

  always_ff @(posedge tck) begin
    if (clk_tck_ack_level_q && !ack_first_q) begin
      answer_at_ack_q <= clk_tck_rsp_data_q;
    end
  end

  a_answer_stable_to_capture :
  assert property (@(negedge tck) disable iff (!trst_n)
      tck_ack_seen |-> clk_tck_rsp_data_q == answer_at_ack_q);

  // clk side
  a_exec_on_rising_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      clk_req_valid |-> clk_tck_req_level_sync && !$past(
      clk_tck_req_level_sync
  ));

  a_exec_single_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) clk_req_valid |=> !clk_req_valid);

  a_clk_req_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) clk_tck_req_level_sync && $past(
      clk_tck_req_level_sync
  ) |-> $stable(
      clk_req_data
  ));

  a_exec_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) clk_req_valid |-> !clk_exec_q);

  a_rsp_for_exec :
  assert property (@(posedge clk) disable iff (!rst_n)
      clk_rsp_valid |-> clk_exec_q || clk_req_valid);

  a_ack_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(clk_tck_ack_level_q) |-> !clk_exec_q);

  a_ack_follows_req :
  assert property (@(posedge clk) disable iff (!rst_n) clk_tck_ack_level_q |-> $past(
      clk_tck_req_level_sync
  ));

  // The answer and the stale flag settle a cycle before the acknowledge rises
  a_answer_settled_before_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      clk_tck_ack_level_q
  ) |-> $stable(
      clk_tck_rsp_data_q
  ) && $stable(
      clk_tck_rsp_stale_q
  ));

  a_rsp_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) clk_tck_ack_level_q && $past(
      clk_tck_ack_level_q
  ) |-> $stable(
      clk_tck_rsp_data_q
  ));

  // Each request the TAP makes is executed at most once, and never one it did
  // not make. Its answer comes once, and is the answer of its execution, or
  // the dropped answer if rst_n met it. The accept toggle carries the request
  // count into clk.
  localparam int unsigned AnswerAgeW = 5;
  localparam logic [AnswerAgeW-1:0] AnswerAgeLimit = AnswerAgeW'(16);

  logic                  accept_toggle_q;
  logic                  accept_toggle_clk_q;
  logic                  request_new;
  logic [ REQ_WIDTH-1:0] request_data_q;
  logic                  request_waiting_q;
  logic                  request_executed_q;
  logic [           3:0] reset_epoch_q;
  logic [           3:0] request_epoch_q;
  logic                  request_in_reset_q;
  logic [ RSP_WIDTH-1:0] request_answer_q;
  logic [AnswerAgeW-1:0] request_age_q;

  // rst_n can be asserted between clk edges, so its count runs on its edge.
  // A request made while rst_n is low is answered as dropped too.
  always_ff @(negedge rst_n) begin
    reset_epoch_q <= reset_epoch_q + 4'd1;
  end

  always_ff @(negedge tck) begin
    if (trst_n && tck_req_accept) begin
      accept_toggle_q    <= !accept_toggle_q;
      request_data_q     <= tck_req_data;
      request_epoch_q    <= reset_epoch_q;
      request_in_reset_q <= !rst_n;
    end
  end

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      request_waiting_q <= 1'b0;
    end else if (tck_req_accept || tck_rsp_valid) begin
      request_waiting_q <= tck_req_accept;
    end
  end

  assign request_new = accept_toggle_clk_q != accept_toggle_q;

  always_ff @(posedge clk) begin
    accept_toggle_clk_q <= accept_toggle_q;
    if (request_new) begin
      request_executed_q <= clk_req_valid;
    end else begin
      request_executed_q <= request_executed_q || clk_req_valid;
    end
    if (clk_rsp_load) begin
      request_answer_q <= clk_rsp_data;
    end
  end

  // The answer time counts only tck cycles in which clk ran at least four
  // cycles, as in the proof, so a stopped clk or a fast tck is not counted
  logic [7:0] clk_edge_count_q;
  logic [7:0] clk_edge_seen_q;
  logic       tck_cycle_counts;

  always_ff @(posedge clk) begin
    clk_edge_count_q <= clk_edge_count_q + 8'd1;
  end

  assign tck_cycle_counts = (clk_edge_count_q - clk_edge_seen_q) >= 8'd4;

  always_ff @(posedge tck or negedge rst_n) begin
    if (!rst_n) begin
      request_age_q <= '0;
    end else if (!request_waiting_q) begin
      request_age_q <= '0;
    end else if (tck_cycle_counts && request_age_q != '1) begin
      request_age_q <= request_age_q + 1'b1;
    end
  end

  always_ff @(posedge tck) begin
    clk_edge_seen_q <= clk_edge_count_q;
  end

  a_exec_once_per_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      clk_req_valid |-> !request_new && !request_executed_q && clk_req_data == request_data_q);

  a_answer_once_per_request :
  assert property (@(negedge tck) disable iff (!trst_n) tck_rsp_valid |-> request_waiting_q);

  a_answer_is_own :
  assert property (@(negedge tck) disable iff (!trst_n)
      tck_rsp_valid |-> tck_rsp_stale_q ? request_in_reset_q || request_epoch_q != reset_epoch_q
      : request_executed_q && tck_rsp_data_q == request_answer_q);

  a_answer_in_time :
  assert property (@(negedge tck) disable iff (!trst_n) request_age_q <= AnswerAgeLimit);

endmodule
