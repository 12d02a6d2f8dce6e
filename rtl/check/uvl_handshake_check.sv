// Handshake protocol checks
module uvl_handshake_check #(
    parameter int unsigned REQ_WIDTH = 1,
    parameter int unsigned RSP_WIDTH = 1
) (
    input logic                 tck,
    input logic                 trst_n,
    input logic                 tck_req_valid,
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
    input logic                 clk_exec_q,
    input logic                 clk_tck_req_level_sync,
    input logic                 clk_tck_ack_level_q,
    input logic [RSP_WIDTH-1:0] clk_tck_rsp_data_q,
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

  a_rsp_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) clk_tck_ack_level_q && $past(
      clk_tck_ack_level_q
  ) |-> $stable(
      clk_tck_rsp_data_q
  ));

endmodule
